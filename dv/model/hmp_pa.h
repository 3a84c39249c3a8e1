#ifndef HMP_PA_H
#define HMP_PA_H

#include <array>
#include <complex>
#include <cstdint>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "hmp_model.h"

namespace hmp {

// Behavioral PA. The DAC word x (LSB) is scaled to u = k x, where k puts the
// 1 dB compression amplitude of the static characteristic (|u| = 1) exactly
// backoff_db above the drive rms: k = 10^(-backoff_db / 20) / rms. The drive
// rms is the one pinned by set_reference_rms, or else the rms of the whole
// dac vector given to run. The output is y = w / k, so it is in DAC LSB with
// unity small-signal gain at the main tap.
//
//   w(n) = sum_m a_m F(u(n-m)) + sum_l b_l u(n) |u(n-l)|^2
//   F(u) = u / (1 + (|u| / A_sat)^(2p))^(1 / (2p)) * exp(j alpha |u|^2 / (1 + |u|^2 / beta^2))
//
// with m from 0 to 2 and l from 1 to 2. Every run starts from zero state and
// counts samples from the first element of dac.
struct PaCoefficients {
  std::string name;
  double smoothness = 1.0;     // p
  double saturation = 2.0;     // A_sat, in units of the 1 dB compression amplitude
  double am_pm = 0.0;          // alpha, radians
  double am_pm_knee = 1.0;     // beta
  std::array<std::complex<double>, 3> main{};   // a_m
  std::array<std::complex<double>, 2> cross{};  // b_l
};

PaCoefficients pa_coefficients(const std::string& name);  // "default" or "strong", throws otherwise

class PaModel {
 public:
  explicit PaModel(const std::string& name);

  // coefficients of `name` in force from dac sample `sample` of every run
  void change_at(uint64_t sample, const std::string& name);

  void set_reference_rms(double rms_lsb);  // zero measures each run's own rms
  double reference_rms() const { return reference_rms_; }

  // samples of dac are numbered from first_sample for the schedule
  std::vector<std::complex<double>> run(const std::vector<Iq>& dac, double backoff_db, uint64_t first_sample = 0) const;

  // streaming run, one DAC sample per call, with a pinned reference rms
  struct State {
    std::array<std::complex<double>, 3> history{};
    uint64_t sample = 0;
  };
  std::complex<double> step(State& state, const Iq& dac, double backoff_db) const;

  // name of the coefficients in force at a sample
  const std::string& name_at(uint64_t sample) const { return coefficients_at(sample).name; }

  // static characteristic of the main tap at |u| (1 dB compression amplitude units)
  double am_am(double amplitude, uint64_t sample = 0) const;  // gain |F(u)| / |u|
  double am_pm(double amplitude, uint64_t sample = 0) const;  // phase in radians

 private:
  const PaCoefficients& coefficients_at(uint64_t sample) const;

  std::vector<std::pair<uint64_t, PaCoefficients>> schedule_;
  double reference_rms_ = 0.0;
};

// observation path: y(n - delay - fraction), then gain, DC offset, white
// gaussian noise, rounding to 14 bits and saturation to -8192..8191
struct ObsConfig {
  int delay = 37;
  double fraction = 0.3;                          // 0 to 1 sample
  std::complex<double> gain{0.17, 0.11};          // obs LSB per PA output LSB
  std::complex<double> dc_offset{12.0, -7.0};     // obs LSB
  double noise_rms = 1.0;                         // obs LSB per component
  uint64_t seed = 1;
};

class ObsModel {
 public:
  ObsModel() = default;
  explicit ObsModel(const ObsConfig& config) : config_(config) {}

  // one element per sample, [0] I and [1] Q, each 14-bit signed
  std::vector<std::array<int32_t, 2>> run(const std::vector<std::complex<double>>& pa) const;

  const ObsConfig& config() const { return config_; }

 private:
  ObsConfig config_;
};

// The same observation path one sample at a time. Sample t of the output is
// the PA output at t - delay - fraction, so the delay must be at least 15
// samples for the interpolation taps to stay causal. The signal part can be
// scaled per sample, which forces a saturated or near-silent observation.
class ObsStream {
 public:
  explicit ObsStream(const ObsConfig& config);

  // new delay, fraction, gain, DC offset and noise level; the delay line and the noise generator carry on
  void configure(const ObsConfig& config);
  const ObsConfig& config() const { return config_; }

  std::array<int32_t, 2> step(std::complex<double> pa, double scale = 1.0);

 private:
  ObsConfig config_;
  std::vector<double> taps_;
  std::vector<std::complex<double>> line_;
  size_t head_ = 0;
  std::mt19937_64 generator_;
  std::normal_distribution<double> noise_{0.0, 1.0};
};

}  // namespace hmp

#endif
