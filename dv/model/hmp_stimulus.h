#ifndef HMP_STIMULUS_H
#define HMP_STIMULUS_H

#include <complex>
#include <cstdint>
#include <vector>

#include "hmp_model.h"

namespace hmp {

constexpr double kCarrierRate = 30.72e6;
constexpr int kOfdmFftSize = 2048;
constexpr int kOfdmCyclicPrefix = 144;
constexpr int kOfdmSymbolLength = kOfdmFftSize + kOfdmCyclicPrefix;
constexpr double kSubcarrierSpacing = 15e3;

// 64-QAM OFDM at 30.72 Msample/s, symbols * 2192 samples, rms in dBFS of 32767
std::vector<Iq> ofdm_carrier(int occupied_subcarriers, int symbols, double rms_dbfs, uint64_t seed);

// same samples, and the QAM symbol of every occupied subcarrier, symbol-major
// in ascending frequency, unit mean power
std::vector<Iq> ofdm_carrier(int occupied_subcarriers, int symbols, double rms_dbfs, uint64_t seed,
                             std::vector<std::complex<double>>* qam_symbols);

// in-place radix-2 FFT, size a power of two, inverse without the 1/N scale
void fft(std::vector<std::complex<double>>& data, bool inverse);

// Kaiser window of shape beta at ratio = offset / half length, from -1 to 1
double kaiser(double ratio, double beta);

}  // namespace hmp

#endif
