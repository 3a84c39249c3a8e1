#include "hmp_stimulus.h"

#include <algorithm>
#include <cmath>
#include <random>
#include <stdexcept>

namespace hmp {

namespace {

constexpr double kPi = 3.14159265358979323846;

// spectral cleanup filter, cutoff between the last subcarrier and the 40 dB point
constexpr int kCleanupTaps = 511;
constexpr double kCleanupBeta = 7.0;
constexpr double kCleanupMargin = 0.35e6;

std::vector<double> lowpass(int taps, double cutoff_normalized, double beta) {
  std::vector<double> h(static_cast<size_t>(taps));
  const double centre = 0.5 * (taps - 1);
  for (int k = 0; k < taps; ++k) {
    const double t = k - centre;
    const double window = kaiser(t / centre, beta);
    const double sinc = t == 0.0 ? 2.0 * cutoff_normalized
                                 : std::sin(2.0 * kPi * cutoff_normalized * t) / (kPi * t);
    h[static_cast<size_t>(k)] = sinc * window;
  }
  return h;
}

std::complex<double> qam64(uint64_t bits) {
  const double i_level = 2.0 * static_cast<double>(bits & 7) - 7.0;
  const double q_level = 2.0 * static_cast<double>((bits >> 3) & 7) - 7.0;
  return std::complex<double>(i_level, q_level) / std::sqrt(42.0);
}

}  // namespace

double kaiser(double ratio, double beta) {
  auto bessel_i0 = [](double x) {
    double sum = 1.0;
    double term = 1.0;
    for (int k = 1; k < 60; ++k) {
      term *= (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
      if (term < 1e-17 * sum) {
        break;
      }
    }
    return sum;
  };
  return bessel_i0(beta * std::sqrt(std::max(0.0, 1.0 - ratio * ratio))) / bessel_i0(beta);
}

void fft(std::vector<std::complex<double>>& data, bool inverse) {
  const size_t n = data.size();
  if (n == 0 || (n & (n - 1)) != 0) {
    throw std::invalid_argument("fft size must be a power of two");
  }

  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) {
      j ^= bit;
    }
    j ^= bit;
    if (i < j) {
      std::swap(data[i], data[j]);
    }
  }

  for (size_t length = 2; length <= n; length <<= 1) {
    const double angle = (inverse ? 2.0 : -2.0) * kPi / static_cast<double>(length);
    for (size_t start = 0; start < n; start += length) {
      for (size_t k = 0; k < length / 2; ++k) {
        const std::complex<double> w = std::polar(1.0, angle * static_cast<double>(k));
        const std::complex<double> even = data[start + k];
        const std::complex<double> odd = data[start + k + length / 2] * w;
        data[start + k] = even + odd;
        data[start + k + length / 2] = even - odd;
      }
    }
  }
}

std::vector<Iq> ofdm_carrier(int occupied_subcarriers, int symbols, double rms_dbfs, uint64_t seed) {
  return ofdm_carrier(occupied_subcarriers, symbols, rms_dbfs, seed, nullptr);
}

std::vector<Iq> ofdm_carrier(int occupied_subcarriers, int symbols, double rms_dbfs, uint64_t seed,
                             std::vector<std::complex<double>>* qam_symbols) {
  if (occupied_subcarriers <= 0 || occupied_subcarriers % 2 != 0 || occupied_subcarriers >= kOfdmFftSize ||
      symbols <= 0) {
    throw std::invalid_argument("ofdm_carrier: bad subcarrier or symbol count");
  }

  std::mt19937_64 generator(seed);
  const int half = occupied_subcarriers / 2;
  const size_t length = static_cast<size_t>(symbols) * kOfdmSymbolLength;
  std::vector<std::complex<double>> burst(length);
  if (qam_symbols != nullptr) {
    qam_symbols->clear();
    qam_symbols->reserve(static_cast<size_t>(symbols) * static_cast<size_t>(occupied_subcarriers));
  }

  // symbols, cyclic prefix first
  std::vector<std::complex<double>> bins(kOfdmFftSize);
  for (int symbol = 0; symbol < symbols; ++symbol) {
    std::fill(bins.begin(), bins.end(), std::complex<double>());
    for (int k = -half; k <= half; ++k) {
      if (k == 0) {
        continue;
      }
      const std::complex<double> point = qam64(generator() >> 58);
      bins[static_cast<size_t>((k + kOfdmFftSize) % kOfdmFftSize)] = point;
      if (qam_symbols != nullptr) {
        qam_symbols->push_back(point);
      }
    }
    fft(bins, true);

    const size_t base = static_cast<size_t>(symbol) * kOfdmSymbolLength;
    for (int t = 0; t < kOfdmSymbolLength; ++t) {
      const int source = (t - kOfdmCyclicPrefix + kOfdmFftSize) % kOfdmFftSize;
      burst[base + static_cast<size_t>(t)] = bins[static_cast<size_t>(source)];
    }
  }

  // The symbol edges leave sinc sidelobes at about -32 dBc beyond the band, so
  // the burst is low-pass filtered, circularly so that it can be repeated.
  const double cutoff = (half * kSubcarrierSpacing + kCleanupMargin) / kCarrierRate;
  const std::vector<double> h = lowpass(kCleanupTaps, cutoff, kCleanupBeta);
  const long centre = kCleanupTaps / 2;
  std::vector<std::complex<double>> filtered(length);
  const long n_total = static_cast<long>(length);
  for (long n = 0; n < n_total; ++n) {
    std::complex<double> sum;
    for (long k = 0; k < kCleanupTaps; ++k) {
      long index = (n - k + centre) % n_total;
      if (index < 0) {
        index += n_total;
      }
      sum += h[static_cast<size_t>(k)] * burst[static_cast<size_t>(index)];
    }
    filtered[static_cast<size_t>(n)] = sum;
  }

  // level and quantization
  double power = 0.0;
  for (const auto& sample : filtered) {
    power += std::norm(sample);
  }
  power /= static_cast<double>(length);
  const double scale = 32767.0 * std::pow(10.0, rms_dbfs / 20.0) / std::sqrt(power);

  std::vector<Iq> out(length);
  for (size_t n = 0; n < length; ++n) {
    const double i_value = std::nearbyint(filtered[n].real() * scale);
    const double q_value = std::nearbyint(filtered[n].imag() * scale);
    out[n].i = static_cast<int32_t>(std::clamp(i_value, -32767.0, 32767.0));
    out[n].q = static_cast<int32_t>(std::clamp(q_value, -32767.0, 32767.0));
  }
  return out;
}

}  // namespace hmp
