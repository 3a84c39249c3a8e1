#ifndef HMP_SIM_SIGNALS_H
#define HMP_SIM_SIGNALS_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "hmp_model.h"

namespace sim {

// carrier stimulus, 64-QAM OFDM or seeded complex noise
std::vector<hmp::Iq> noise_carrier(size_t samples, double rms_dbfs, uint64_t seed);
std::vector<hmp::Iq> ofdm(int subcarriers, size_t samples, double rms_dbfs, uint64_t seed);

hmp::PulseTable make_pulse(const std::vector<double>& offsets_hz, const std::vector<double>& bandwidths_hz);
uint32_t make_threshold(double papr_db, double rms);

// predistorter tables
hmp::LutBank random_bank(const hmp::Params& params, uint64_t seed, int spread);

// NCO word for an offset in Hz at 30.72 Msample/s
uint32_t nco_word(double offset_hz);

// rms of a stream, in LSB
double rms(const std::vector<hmp::Iq>& samples, size_t first = 0);

bool write_iq16(const std::string& path, const std::vector<hmp::Iq>& samples);

// runs a project script, returns its exit status and collects `key value` lines
int run_script(const std::string& script, const std::string& arguments, std::map<std::string, double>& values,
               std::string& output);

std::string repository_root();

}  // namespace sim

#endif
