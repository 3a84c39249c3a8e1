#include "hmp_pulse.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <stdexcept>

#include "hmp_stimulus.h"

namespace hmp {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kWindowBeta = 7.0;

}  // namespace

PulseTable cfr_pulse(const std::vector<double>& offsets_hz, const std::vector<double>& bandwidths_hz) {
  if (offsets_hz.empty() || offsets_hz.size() != bandwidths_hz.size()) {
    throw std::invalid_argument("cfr_pulse: one offset and one bandwidth per carrier");
  }

  std::vector<std::complex<double>> pulse(kPulseTaps);
  for (int t = 0; t < kPulseTaps; ++t) {
    const double lag = t - kPulseCenter;
    const double window = kaiser(lag / kPulseCenter, kWindowBeta);

    std::complex<double> sum;
    for (size_t carrier = 0; carrier < offsets_hz.size(); ++carrier) {
      const double width = bandwidths_hz[carrier] / kFastRate;
      const double kernel = lag == 0.0 ? width : std::sin(kPi * width * lag) / (kPi * lag);
      sum += kernel * std::polar(1.0, 2.0 * kPi * offsets_hz[carrier] / kFastRate * lag);
    }
    pulse[static_cast<size_t>(t)] = sum * window;
  }

  // unity at the centre tap
  const double centre = pulse[kPulseCenter].real();
  PulseTable table{};
  for (int t = 0; t < kPulseTaps; ++t) {
    const std::complex<double> tap = pulse[static_cast<size_t>(t)] * (32767.0 / centre);
    table[static_cast<size_t>(t)].i = static_cast<int32_t>(std::clamp(std::nearbyint(tap.real()), -32767.0, 32767.0));
    table[static_cast<size_t>(t)].q = static_cast<int32_t>(std::clamp(std::nearbyint(tap.imag()), -32767.0, 32767.0));
  }
  table[kPulseCenter] = Iq{32767, 0};
  return table;
}

uint32_t cfr_threshold(double papr_db, double rms) {
  const double value = std::nearbyint(rms * std::pow(10.0, papr_db / 20.0));
  return static_cast<uint32_t>(std::clamp(value, 1.0, 65535.0));
}

}  // namespace hmp
