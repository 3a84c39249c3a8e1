#include "hmp_pa.h"

#include <algorithm>
#include <cmath>
#include <random>
#include <stdexcept>

namespace hmp {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kDegree = kPi / 180.0;
constexpr int kSincHalfTaps = 16;
constexpr double kSincBeta = 8.0;

double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  for (int k = 1; k < 60; ++k) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

// saturation amplitude that puts |F(1)| exactly 1 dB down
double saturation_for(double smoothness) {
  return std::pow(std::pow(10.0, smoothness / 10.0) - 1.0, -1.0 / (2.0 * smoothness));
}

std::complex<double> characteristic(const PaCoefficients& pa, std::complex<double> u) {
  const double amplitude = std::abs(u);
  const double power = amplitude * amplitude;
  const double saturation = saturation_for(pa.smoothness);
  const double gain =
      std::pow(1.0 + std::pow(amplitude / saturation, 2.0 * pa.smoothness), -1.0 / (2.0 * pa.smoothness));
  const double knee = pa.am_pm_knee * pa.am_pm_knee;
  const double phase = pa.am_pm * power / (1.0 + power / knee);
  return u * std::polar(gain, phase);
}

double rms_of(const std::vector<Iq>& samples) {
  if (samples.empty()) {
    return 0.0;
  }
  double power = 0.0;
  for (const auto& sample : samples) {
    power += static_cast<double>(sample.i) * sample.i + static_cast<double>(sample.q) * sample.q;
  }
  return std::sqrt(power / static_cast<double>(samples.size()));
}

// kaiser-windowed sinc fractional delay taps for lags -15 to 16
std::vector<double> fraction_taps(double fraction) {
  std::vector<double> taps(2 * kSincHalfTaps);
  double tap_sum = 0.0;
  for (int k = -kSincHalfTaps + 1; k <= kSincHalfTaps; ++k) {
    const double t = k - fraction;
    const double sinc = std::abs(t) < 1e-12 ? 1.0 : std::sin(kPi * t) / (kPi * t);
    const double ratio = t / (kSincHalfTaps + 0.5);
    const double window = bessel_i0(kSincBeta * std::sqrt(std::max(0.0, 1.0 - ratio * ratio))) / bessel_i0(kSincBeta);
    taps[static_cast<size_t>(k + kSincHalfTaps - 1)] = sinc * window;
    tap_sum += sinc * window;
  }
  for (auto& tap : taps) {
    tap /= tap_sum;
  }
  return taps;
}

int32_t quantize14(double value) { return static_cast<int32_t>(std::clamp(value, -8192.0, 8191.0)); }

}  // namespace

PaCoefficients pa_coefficients(const std::string& name) {
  PaCoefficients pa;
  pa.name = name;
  if (name == "default") {
    pa.smoothness = 1.0;
    pa.am_pm = 6.0 * kDegree;
    pa.am_pm_knee = 1.5;
    pa.main = {std::complex<double>(1.0, 0.0), std::complex<double>(0.06, -0.03),
               std::complex<double>(-0.015, 0.01)};
    pa.cross = {std::complex<double>(-0.04, 0.02), std::complex<double>(0.015, -0.008)};
  } else if (name == "strong") {
    pa.smoothness = 0.8;
    pa.am_pm = 12.0 * kDegree;
    pa.am_pm_knee = 1.2;
    pa.main = {std::complex<double>(1.0, 0.0), std::complex<double>(0.12, -0.06),
               std::complex<double>(-0.04, 0.03)};
    pa.cross = {std::complex<double>(-0.05, 0.025), std::complex<double>(0.02, -0.012)};
  } else {
    throw std::invalid_argument("unknown PA model " + name);
  }
  return pa;
}

PaModel::PaModel(const std::string& name) { schedule_.emplace_back(0, pa_coefficients(name)); }

void PaModel::change_at(uint64_t sample, const std::string& name) {
  auto entry = std::make_pair(sample, pa_coefficients(name));
  auto position = std::upper_bound(schedule_.begin(), schedule_.end(), sample,
                                   [](uint64_t key, const auto& item) { return key < item.first; });
  schedule_.insert(position, entry);
}

void PaModel::set_reference_rms(double rms_lsb) { reference_rms_ = rms_lsb; }

const PaCoefficients& PaModel::coefficients_at(uint64_t sample) const {
  const PaCoefficients* current = &schedule_.front().second;
  for (const auto& item : schedule_) {
    if (item.first > sample) {
      break;
    }
    current = &item.second;
  }
  return *current;
}

double PaModel::am_am(double amplitude, uint64_t sample) const {
  if (amplitude <= 0.0) {
    return 1.0;
  }
  return std::abs(characteristic(coefficients_at(sample), amplitude)) / amplitude;
}

double PaModel::am_pm(double amplitude, uint64_t sample) const {
  return std::arg(characteristic(coefficients_at(sample), std::max(amplitude, 1e-12)));
}

std::vector<std::complex<double>> PaModel::run(const std::vector<Iq>& dac, double backoff_db,
                                                uint64_t first_sample) const {
  std::vector<std::complex<double>> out(dac.size());
  const double rms = reference_rms_ > 0.0 ? reference_rms_ : rms_of(dac);
  if (rms <= 0.0) {
    return out;
  }
  const double scale = std::pow(10.0, -backoff_db / 20.0) / rms;

  std::array<std::complex<double>, 3> history{};
  size_t next_change = 1;
  const PaCoefficients* pa = &schedule_.front().second;
  for (size_t n = 0; n < dac.size(); ++n) {
    while (next_change < schedule_.size() && schedule_[next_change].first <= first_sample + n) {
      pa = &schedule_[next_change].second;
      ++next_change;
    }

    history[2] = history[1];
    history[1] = history[0];
    history[0] = std::complex<double>(dac[n].i, dac[n].q) * scale;

    std::complex<double> w;
    for (size_t m = 0; m < pa->main.size(); ++m) {
      w += pa->main[m] * characteristic(*pa, history[m]);
    }
    for (size_t l = 0; l < pa->cross.size(); ++l) {
      w += pa->cross[l] * history[0] * std::norm(history[l + 1]);
    }
    out[n] = w / scale;
  }
  return out;
}

std::complex<double> PaModel::step(State& state, const Iq& dac, double backoff_db) const {
  if (reference_rms_ <= 0.0) {
    throw std::invalid_argument("PaModel::step needs a pinned reference rms");
  }
  const double scale = std::pow(10.0, -backoff_db / 20.0) / reference_rms_;
  const PaCoefficients& pa = coefficients_at(state.sample);
  auto& history = state.history;
  history[2] = history[1];
  history[1] = history[0];
  history[0] = std::complex<double>(dac.i, dac.q) * scale;
  std::complex<double> w;
  for (size_t m = 0; m < pa.main.size(); ++m) {
    w += pa.main[m] * characteristic(pa, history[m]);
  }
  for (size_t l = 0; l < pa.cross.size(); ++l) {
    w += pa.cross[l] * history[0] * std::norm(history[l + 1]);
  }
  ++state.sample;
  return w / scale;
}

std::vector<std::array<int32_t, 2>> ObsModel::run(const std::vector<std::complex<double>>& pa) const {
  if (config_.delay < 0 || config_.fraction < 0.0 || config_.fraction > 1.0) {
    throw std::invalid_argument("ObsModel: delay must be positive and the fraction within 0 to 1");
  }

  const std::vector<double> taps = fraction_taps(config_.fraction);

  std::mt19937_64 generator(config_.seed);
  std::normal_distribution<double> noise(0.0, config_.noise_rms);
  const long length = static_cast<long>(pa.size());
  std::vector<std::array<int32_t, 2>> out(pa.size());
  for (long n = 0; n < length; ++n) {
    std::complex<double> delayed;
    for (int k = -kSincHalfTaps + 1; k <= kSincHalfTaps; ++k) {
      const long index = n - config_.delay - k;
      if (index >= 0 && index < length) {
        delayed += taps[static_cast<size_t>(k + kSincHalfTaps - 1)] * pa[static_cast<size_t>(index)];
      }
    }
    const std::complex<double> value = delayed * config_.gain + config_.dc_offset;
    const double i_value = std::nearbyint(value.real() + (config_.noise_rms > 0.0 ? noise(generator) : 0.0));
    const double q_value = std::nearbyint(value.imag() + (config_.noise_rms > 0.0 ? noise(generator) : 0.0));
    out[static_cast<size_t>(n)][0] = static_cast<int32_t>(std::clamp(i_value, -8192.0, 8191.0));
    out[static_cast<size_t>(n)][1] = static_cast<int32_t>(std::clamp(q_value, -8192.0, 8191.0));
  }
  return out;
}

ObsStream::ObsStream(const ObsConfig& config) : generator_(config.seed) { configure(config); }

void ObsStream::configure(const ObsConfig& config) {
  if (config.delay < kSincHalfTaps - 1 || config.fraction < 0.0 || config.fraction > 1.0) {
    throw std::invalid_argument("ObsStream: the delay must be at least 15 samples and the fraction within 0 to 1");
  }
  config_ = config;
  taps_ = fraction_taps(config.fraction);
  const size_t length = static_cast<size_t>(config.delay + kSincHalfTaps + 1);
  if (line_.size() < length) {
    std::vector<std::complex<double>> longer(length);
    for (size_t age = 0; age < line_.size(); ++age) {
      longer[length - 1 - age] = line_[(head_ + line_.size() - 1 - age) % line_.size()];
    }
    line_ = longer;
    head_ = 0;
  }
}

// line_[head_ - 1] is the newest sample
std::array<int32_t, 2> ObsStream::step(std::complex<double> pa, double scale) {
  const size_t size = line_.size();
  line_[head_] = pa;
  head_ = (head_ + 1) % size;
  std::complex<double> delayed;
  for (int k = -kSincHalfTaps + 1; k <= kSincHalfTaps; ++k) {
    const size_t age = static_cast<size_t>(config_.delay + k);
    delayed += taps_[static_cast<size_t>(k + kSincHalfTaps - 1)] * line_[(head_ + size - 1 - age) % size];
  }
  const std::complex<double> value = delayed * config_.gain * scale + config_.dc_offset;
  const double noise_i = config_.noise_rms > 0.0 ? noise_(generator_) * config_.noise_rms : 0.0;
  const double noise_q = config_.noise_rms > 0.0 ? noise_(generator_) * config_.noise_rms : 0.0;
  return {quantize14(std::nearbyint(value.real() + noise_i)), quantize14(std::nearbyint(value.imag() + noise_q))};
}

}  // namespace hmp
