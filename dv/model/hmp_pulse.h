#ifndef HMP_PULSE_H
#define HMP_PULSE_H

#include <cstdint>
#include <vector>

#include "hmp_model.h"

namespace hmp {

constexpr double kFastRate = 153.6e6;

// cancellation pulse for the active carriers at 153.6 Msample/s, one entry of
// offsets_hz and bandwidths_hz (occupied bandwidth) per carrier; h[127] is
// real and 32767, so a peak of amplitude c is cancelled by c * h / 2^15
PulseTable cfr_pulse(const std::vector<double>& offsets_hz, const std::vector<double>& bandwidths_hz);

// threshold magnitude in LSB for a PAPR target over a signal of the given rms
// in LSB, round(rms * 10^(papr_db / 20)) clamped to 1..65535
uint32_t cfr_threshold(double papr_db, double rms);

}  // namespace hmp

#endif
