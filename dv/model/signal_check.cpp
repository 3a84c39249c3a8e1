#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

#include "hmp_dpd_ref.h"
#include "hmp_model.h"
#include "hmp_pa.h"
#include "hmp_pulse.h"
#include "hmp_stimulus.h"

namespace {

using Complex = std::complex<double>;
using Signal = std::vector<Complex>;

constexpr double kPi = 3.14159265358979323846;

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name, const std::string& detail) {
  std::printf("%-4s %-44s %s\n", condition ? "ok" : "FAIL", name.c_str(), detail.c_str());
  (condition ? passed : failed)++;
}

std::string format(const char* pattern, double a, double b = 0.0, double c = 0.0) {
  char buffer[160];
  std::snprintf(buffer, sizeof buffer, pattern, a, b, c);
  return buffer;
}

Signal to_complex(const std::vector<hmp::Iq>& x) {
  Signal out(x.size());
  for (size_t n = 0; n < x.size(); ++n) {
    out[n] = Complex(x[n].i, x[n].q);
  }
  return out;
}

std::vector<hmp::Iq> quantize(const Signal& x) {
  std::vector<hmp::Iq> out(x.size());
  for (size_t n = 0; n < x.size(); ++n) {
    out[n].i = static_cast<int32_t>(std::clamp(std::nearbyint(x[n].real()), -32767.0, 32767.0));
    out[n].q = static_cast<int32_t>(std::clamp(std::nearbyint(x[n].imag()), -32767.0, 32767.0));
  }
  return out;
}

std::string analyze_script;
std::string dump_dir;

bool write_iq16(const std::string& path, const std::vector<hmp::Iq>& x) {
  std::ofstream file(path, std::ios::binary);
  for (const auto& sample : x) {
    const int16_t pair[2] = {static_cast<int16_t>(sample.i), static_cast<int16_t>(sample.q)};
    file.write(reinterpret_cast<const char*>(pair), sizeof pair);
  }
  return static_cast<bool>(file);
}

// aclr_db from the analysis script, NaN when it did not run
double script_aclr(const std::string& path) {
  const std::string command = "python3 " + analyze_script + " " + path + " --no-papr";
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe == nullptr) {
    return std::nan("");
  }
  double value = std::nan("");
  char line[256];
  while (std::fgets(line, sizeof line, pipe) != nullptr) {
    double parsed = 0.0;
    if (std::sscanf(line, "aclr_db %lf", &parsed) == 1) {
      value = parsed;
    }
  }
  return pclose(pipe) == 0 ? value : std::nan("");
}

double mean_power(const Signal& x) {
  double power = 0.0;
  for (const auto& sample : x) {
    power += std::norm(sample);
  }
  return power / static_cast<double>(x.size());
}

double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  for (int k = 1; k < 60; ++k) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

// welch estimate, hann window, half overlap, bins in fft order
std::vector<double> psd(const Signal& x, size_t size) {
  std::vector<double> window(size);
  for (size_t k = 0; k < size; ++k) {
    window[k] = 0.5 - 0.5 * std::cos(2.0 * kPi * static_cast<double>(k) / static_cast<double>(size));
  }
  std::vector<double> sum(size, 0.0);
  Signal block(size);
  for (size_t start = 0; start + size <= x.size(); start += size / 2) {
    for (size_t k = 0; k < size; ++k) {
      block[k] = x[start + k] * window[k];
    }
    hmp::fft(block, false);
    for (size_t k = 0; k < size; ++k) {
      sum[k] += std::norm(block[k]);
    }
  }
  return sum;
}

double band_power(const std::vector<double>& spectrum, double rate, double low_hz, double high_hz) {
  const size_t size = spectrum.size();
  double power = 0.0;
  for (size_t k = 0; k < size; ++k) {
    double frequency = static_cast<double>(k) * rate / static_cast<double>(size);
    if (frequency >= rate / 2) {
      frequency -= rate;
    }
    if (frequency >= low_hz && frequency <= high_hz) {
      power += spectrum[k];
    }
  }
  return power;
}

// worst adjacent channel of an 18 MHz carrier at 0 Hz, 18 MHz at +-20 MHz
double aclr_db(const Signal& x) {
  const std::vector<double> spectrum = psd(x, 4096);
  const double carrier = band_power(spectrum, hmp::kFastRate, -9e6, 9e6);
  const double lower = band_power(spectrum, hmp::kFastRate, -29e6, -11e6);
  const double upper = band_power(spectrum, hmp::kFastRate, 11e6, 29e6);
  return 10.0 * std::log10(std::max(lower, upper) / carrier);
}

// 5x interpolation at 153.6 Msample/s, circular
Signal upsample(const Signal& x) {
  constexpr int kFactor = 5;
  constexpr int kTaps = 64 * kFactor + 1;
  constexpr double kBeta = 8.0;
  std::vector<double> h(kTaps);
  const double centre = 0.5 * (kTaps - 1);
  for (int k = 0; k < kTaps; ++k) {
    const double t = k - centre;
    const double sinc = t == 0.0 ? 1.0 : std::sin(kPi * t / kFactor) / (kPi * t / kFactor);
    h[static_cast<size_t>(k)] = sinc * bessel_i0(kBeta * std::sqrt(1.0 - (t / centre) * (t / centre))) / bessel_i0(kBeta);
  }
  const long length = static_cast<long>(x.size());
  const long out_length = length * kFactor;
  Signal out(static_cast<size_t>(out_length));
  for (long n = 0; n < out_length; ++n) {
    Complex sum;
    for (int k = static_cast<int>((n + static_cast<long>(centre)) % kFactor); k < kTaps; k += kFactor) {
      long index = (n + static_cast<long>(centre) - k) / kFactor;
      index = ((index % length) + length) % length;
      sum += h[static_cast<size_t>(k)] * x[static_cast<size_t>(index)];
    }
    out[static_cast<size_t>(n)] = sum;
  }
  return out;
}

// peak cancellation in double with the same pulse and threshold rule
Signal cancel_peaks(Signal x, const hmp::PulseTable& pulse, double thresh, int passes) {
  const long length = static_cast<long>(x.size());
  for (int pass = 0; pass < passes; ++pass) {
    Signal correction(x.size());
    for (long n = 1; n + 1 < length; ++n) {
      const double power = std::norm(x[static_cast<size_t>(n)]);
      if (power <= thresh * thresh || power < std::norm(x[static_cast<size_t>(n - 1)]) ||
          power <= std::norm(x[static_cast<size_t>(n + 1)])) {
        continue;
      }
      const Complex amplitude = x[static_cast<size_t>(n)] * (1.0 - thresh / std::sqrt(power));
      for (int t = 0; t < hmp::kPulseTaps; ++t) {
        const long index = n + t - hmp::kPulseCenter;
        if (index >= 0 && index < length) {
          const hmp::Iq& tap = pulse[static_cast<size_t>(t)];
          correction[static_cast<size_t>(index)] += amplitude * Complex(tap.i, tap.q) / 32768.0;
        }
      }
    }
    for (long n = 0; n < length; ++n) {
      x[static_cast<size_t>(n)] -= correction[static_cast<size_t>(n)];
    }
  }
  return x;
}

void check_stimulus() {
  std::vector<Complex> symbols;
  const std::vector<hmp::Iq> carrier = hmp::ofdm_carrier(1200, 8, -14.0, 7, &symbols);
  const Signal x = to_complex(carrier);

  check(carrier.size() == 8u * hmp::kOfdmSymbolLength, "ofdm length", format("%.0f samples", carrier.size()));

  const double level = 10.0 * std::log10(mean_power(x) / (32767.0 * 32767.0));
  check(std::abs(level + 14.0) <= 0.1, "ofdm rms level", format("%.3f dBFS for -14", level));

  const std::vector<double> spectrum = psd(x, 2048);
  const double total = band_power(spectrum, hmp::kCarrierRate, -2e7, 2e7);
  const double outside = total - band_power(spectrum, hmp::kCarrierRate, -9.5e6, 9.5e6);
  const double leak = 10.0 * std::log10(outside / total);
  check(leak <= -40.0, "ofdm power outside +-9.5 MHz", format("%.1f dB", leak));

  const std::vector<hmp::Iq> narrow = hmp::ofdm_carrier(600, 8, -14.0, 7);
  const std::vector<double> narrow_spectrum = psd(to_complex(narrow), 2048);
  const double narrow_total = band_power(narrow_spectrum, hmp::kCarrierRate, -2e7, 2e7);
  const double narrow_leak =
      10.0 * std::log10((narrow_total - band_power(narrow_spectrum, hmp::kCarrierRate, -4.75e6, 4.75e6)) / narrow_total);
  check(narrow_leak <= -40.0, "ofdm 600 power outside +-4.75 MHz", format("%.1f dB", narrow_leak));

  const bool same = hmp::ofdm_carrier(1200, 8, -14.0, 7) == carrier;
  const bool differs = hmp::ofdm_carrier(1200, 8, -14.0, 8) != carrier;
  check(same && differs, "ofdm determinism under seed", same ? (differs ? "repeats, new seed differs" : "seeds agree") : "differs");

  // demodulate and compare with the returned QAM symbols
  double error = 0.0;
  double reference = 0.0;
  Complex gain_sum;
  double gain_power = 0.0;
  std::vector<Complex> received;
  for (int symbol = 0; symbol < 8; ++symbol) {
    Signal bins(hmp::kOfdmFftSize);
    const size_t base = static_cast<size_t>(symbol) * hmp::kOfdmSymbolLength + hmp::kOfdmCyclicPrefix;
    std::copy(x.begin() + static_cast<long>(base), x.begin() + static_cast<long>(base) + hmp::kOfdmFftSize,
              bins.begin());
    hmp::fft(bins, false);
    for (int k = -600; k <= 600; ++k) {
      if (k != 0) {
        received.push_back(bins[static_cast<size_t>((k + hmp::kOfdmFftSize) % hmp::kOfdmFftSize)]);
      }
    }
  }
  const bool counted = received.size() == symbols.size();
  if (counted) {
    for (size_t k = 0; k < symbols.size(); ++k) {
      gain_sum += symbols[k] * std::conj(received[k]);
      gain_power += std::norm(received[k]);
    }
    const Complex gain = gain_sum / gain_power;
    for (size_t k = 0; k < symbols.size(); ++k) {
      error += std::norm(received[k] * gain - symbols[k]);
      reference += std::norm(symbols[k]);
    }
  }
  const double evm = counted ? 100.0 * std::sqrt(error / reference) : 100.0;
  check(counted && evm < 1.0, "ofdm demodulates to its QAM symbols", format("EVM %.3f %%", evm));
}

double pulse_leak_db(const hmp::PulseTable& pulse, const std::vector<double>& offsets,
                     const std::vector<double>& widths, double margin) {
  Signal taps(8192);
  for (int t = 0; t < hmp::kPulseTaps; ++t) {
    taps[static_cast<size_t>(t)] = Complex(pulse[static_cast<size_t>(t)].i, pulse[static_cast<size_t>(t)].q);
  }
  hmp::fft(taps, false);
  double inside = 0.0;
  double total = 0.0;
  for (size_t k = 0; k < taps.size(); ++k) {
    double frequency = static_cast<double>(k) * hmp::kFastRate / static_cast<double>(taps.size());
    if (frequency >= hmp::kFastRate / 2) {
      frequency -= hmp::kFastRate;
    }
    bool in_band = false;
    for (size_t c = 0; c < offsets.size(); ++c) {
      in_band = in_band || std::abs(frequency - offsets[c]) <= widths[c] / 2 + margin;
    }
    total += std::norm(taps[k]);
    inside += in_band ? std::norm(taps[k]) : 0.0;
  }
  return 10.0 * std::log10((total - inside) / total);
}

void check_pulse() {
  const hmp::PulseTable single = hmp::cfr_pulse({0.0}, {18e6});
  const hmp::Iq centre = single[hmp::kPulseCenter];
  check(centre.i == 32767 && centre.q == 0, "pulse centre tap", format("(%.0f, %.0f)", centre.i, centre.q));
  bool symmetric = true;
  for (int t = 0; t < hmp::kPulseTaps; ++t) {
    symmetric = symmetric && single[static_cast<size_t>(t)] == single[static_cast<size_t>(hmp::kPulseTaps - 1 - t)];
  }
  check(symmetric, "pulse one carrier is symmetric", "");
  const double leak = pulse_leak_db(single, {0.0}, {18e6}, 2e6);
  check(leak <= -40.0, "pulse energy beyond 11 MHz", format("%.1f dB", leak));

  const hmp::PulseTable pair = hmp::cfr_pulse({-6e6, 6e6}, {9e6, 9e6});
  const hmp::Iq pair_centre = pair[hmp::kPulseCenter];
  check(pair_centre.i == 32767 && pair_centre.q == 0, "pulse two carriers centre tap",
        format("(%.0f, %.0f)", pair_centre.i, pair_centre.q));
  const double pair_leak = pulse_leak_db(pair, {-6e6, 6e6}, {9e6, 9e6}, 2e6);
  check(pair_leak <= -40.0, "pulse two carriers energy outside bands", format("%.1f dB", pair_leak));
  const double gap_leak = pulse_leak_db(pair, {-6e6, 6e6, 0.0}, {9e6, 9e6, 30e6}, 0.0);
  check(gap_leak <= -40.0, "pulse two carriers energy beyond 15 MHz", format("%.1f dB", gap_leak));

  const uint32_t thresh = hmp::cfr_threshold(8.0, 1000.0);
  check(thresh == 2512 && hmp::cfr_threshold(20.0, 30000.0) == 65535, "cfr threshold",
        format("8 dB over 1000 LSB gives %.0f", thresh));
}

// gain of the PA model at a held amplitude, from its coefficients
Complex expected_gain(const hmp::PaCoefficients& pa, const hmp::PaModel& model, double amplitude) {
  Complex gain;
  for (const auto& tap : pa.main) {
    gain += tap * std::polar(model.am_am(amplitude), model.am_pm(amplitude));
  }
  for (const auto& tap : pa.cross) {
    gain += tap * amplitude * amplitude;
  }
  return gain;
}

void check_pa_probe(const std::string& name, double compression_low, double compression_high, double am_pm_deg) {
  hmp::PaModel pa(name);
  const hmp::PaCoefficients coefficients = hmp::pa_coefficients(name);
  constexpr double kRms = 4000.0;
  constexpr double kBackoff = 6.0;
  pa.set_reference_rms(kRms);
  const double scale = std::pow(10.0, -kBackoff / 20.0) / kRms;

  auto held_gain = [&](double amplitude) {
    const std::vector<hmp::Iq> held(8, hmp::Iq{static_cast<int32_t>(std::nearbyint(amplitude / scale)), 0});
    const std::vector<Complex> out = pa.run(held, kBackoff);
    return out.back() / static_cast<double>(held.back().i);
  };

  const Complex small = held_gain(0.05);
  const Complex at_p1db = held_gain(1.0);
  const double compression = 20.0 * std::log10(std::abs(small) / std::abs(at_p1db));
  const double phase = std::arg(at_p1db / small) * 180.0 / kPi;
  const Complex expected = expected_gain(coefficients, pa, 1.0) / expected_gain(coefficients, pa, 0.05);
  const double expected_compression = -20.0 * std::log10(std::abs(expected));
  const double expected_phase = std::arg(expected) * 180.0 / kPi;

  check(std::abs(compression - expected_compression) < 0.02 && std::abs(phase - expected_phase) < 0.1,
        "pa " + name + " held level matches its formula",
        format("%.3f dB %.2f deg, formula %.3f dB", compression, phase, expected_compression));
  check(compression >= compression_low && compression <= compression_high, "pa " + name + " AM/AM at P1dB amplitude",
        format("%.2f dB compression", compression));
  check(std::abs(phase - am_pm_deg) <= 1.0, "pa " + name + " AM/PM at P1dB amplitude",
        format("%.2f deg, stated %.1f", phase, am_pm_deg));
}

void check_pa_ofdm(const Signal& drive) {
  const hmp::PaModel pa("default");
  const std::vector<hmp::Iq> dac = quantize(drive);
  const std::vector<Complex> out = pa.run(dac, 6.0);
  const double rms = std::sqrt(mean_power(to_complex(dac)));
  const double scale = std::pow(10.0, -6.0 / 20.0) / rms;

  // mean complex gain in amplitude bins of the drive
  auto bin_gain = [&](double low, double high) {
    Complex sum;
    double power = 0.0;
    for (size_t n = 0; n < dac.size(); ++n) {
      const Complex x(dac[n].i, dac[n].q);
      const double amplitude = std::abs(x) * scale;
      if (amplitude >= low && amplitude < high) {
        sum += out[n] * std::conj(x);
        power += std::norm(x);
      }
    }
    return sum / power;
  };
  const Complex small = bin_gain(0.05, 0.15);
  const Complex at_p1db = bin_gain(0.95, 1.05);
  const double compression = 20.0 * std::log10(std::abs(small) / std::abs(at_p1db));
  const double phase = std::arg(at_p1db / small) * 180.0 / kPi;
  check(compression > 0.6 && compression < 1.6, "pa default OFDM at 6 dB, AM/AM near P1dB",
        format("%.2f dB compression", compression));
  check(phase > 2.5 && phase < 6.0, "pa default OFDM at 6 dB, AM/PM near P1dB", format("%.2f deg", phase));

  // coefficient change mid-stream
  hmp::PaModel stepped("default");
  const uint64_t change = dac.size() / 2;
  stepped.change_at(change, "strong");
  const std::vector<Complex> stepped_out = stepped.run(dac, 6.0);
  bool before_same = true;
  for (size_t n = 0; n < change; ++n) {
    before_same = before_same && stepped_out[n] == out[n];
  }
  double after_difference = 0.0;
  for (size_t n = change; n < dac.size(); ++n) {
    after_difference += std::norm(stepped_out[n] - out[n]);
  }
  check(before_same && after_difference > 0.0, "pa change_at switches on its sample",
        before_same ? "identical before, differs after" : "differs before the change");
}

void check_obs() {
  // complex tone, exact delayed value known
  constexpr double kTone = 5.3e6;
  constexpr double kAmplitude = 20000.0;
  const size_t length = 4096;
  std::vector<Complex> pa(length);
  for (size_t n = 0; n < length; ++n) {
    pa[n] = std::polar(kAmplitude, 2.0 * kPi * kTone / hmp::kFastRate * static_cast<double>(n));
  }

  hmp::ObsConfig config;
  config.noise_rms = 0.0;
  const hmp::ObsModel clean(config);
  const auto out = clean.run(pa);
  double worst = 0.0;
  for (size_t n = 100; n < length - 100; ++n) {
    const double delayed = static_cast<double>(n) - config.delay - config.fraction;
    const Complex exact =
        std::polar(kAmplitude, 2.0 * kPi * kTone / hmp::kFastRate * delayed) * config.gain + config.dc_offset;
    worst = std::max(worst, std::abs(Complex(out[n][0], out[n][1]) - exact));
  }
  // rounding of both components plus the interpolator's passband ripple at -70 dB
  const double bound = 0.5 * std::sqrt(2.0) + 3e-4 * kAmplitude * std::abs(config.gain);
  check(worst < bound, "obs delay, fraction, gain and offset", format("worst error %.3f LSB, bound %.3f", worst, bound));

  hmp::ObsConfig noisy;
  noisy.seed = 5;
  const auto first = hmp::ObsModel(noisy).run(pa);
  const auto again = hmp::ObsModel(noisy).run(pa);
  noisy.seed = 6;
  const auto other = hmp::ObsModel(noisy).run(pa);
  double noise_power = 0.0;
  for (size_t n = 100; n < length - 100; ++n) {
    noise_power += std::pow(first[n][0] - out[n][0], 2) + std::pow(first[n][1] - out[n][1], 2);
  }
  const double noise_rms = std::sqrt(noise_power / (2.0 * static_cast<double>(length - 200)));
  check(first == again && first != other, "obs determinism under seed", "");
  check(noise_rms > 0.9 && noise_rms < 1.2, "obs noise level", format("%.3f LSB rms, 1.0 set", noise_rms));

  hmp::ObsConfig hot;
  hot.gain = 1.0;
  const auto clipped = hmp::ObsModel(hot).run(pa);
  int32_t high = 0;
  int32_t low = 0;
  for (const auto& sample : clipped) {
    high = std::max({high, sample[0], sample[1]});
    low = std::min({low, sample[0], sample[1]});
  }
  check(high == 8191 && low == -8192, "obs 14-bit saturation", format("range %.0f to %.0f", low, high));
}

void check_dpd(const Signal& fit_drive, const Signal& test_drive) {
  hmp::Params params;
  const hmp::PaModel pa("default");
  constexpr double kBackoff = 6.0;
  constexpr int32_t kGainOut = hmp::kUnityGain;

  const std::vector<hmp::Iq> fit_x = quantize(fit_drive);
  const std::vector<hmp::Iq> test_x = quantize(test_drive);
  const hmp::DpdFit fit = hmp::fit_dpd(params, pa, fit_x, kBackoff, kGainOut);
  std::string residuals;
  for (double value : fit.fit_error_db) {
    residuals += format(" %.1f", value);
  }
  std::printf("     postinverse residual per iteration (dB):%s\n", residuals.c_str());
  check(fit.converged, "indirect learning converges at 6 dB back-off", fit.failure);

  // driven 4 dB past compression the loop oscillates, and the fit must say so
  const hmp::DpdFit overdriven = hmp::fit_dpd(params, pa, fit_x, -4.0, kGainOut);
  check(!overdriven.converged && !overdriven.failure.empty(), "a diverging fit is reported",
        overdriven.converged ? "reported as converged" : overdriven.failure);

  const std::vector<Complex> pa_out = pa.run(test_x, kBackoff);
  const double without = aclr_db(pa_out);
  const std::vector<hmp::Iq> double_dac =
      hmp::dpd_dac(hmp::dpd_actuate(params, fit.coefficients, test_x), kGainOut);
  const double with_double = aclr_db(pa.run(double_dac, kBackoff));
  check(without > -36.0 && without < -29.0, "pa default ACLR without DPD at 6 dB",
        format("%.2f dBc", without));
  check(without - with_double >= 15.0, "double-precision DPD improves ACLR by 15 dB",
        format("%.2f dBc, improvement %.2f dB", with_double, without - with_double));

  const hmp::LutBank bank = hmp::fit_fixed_lut(params, pa, fit_x, kBackoff, kGainOut);
  check(bank == fit.bank && bank.size() == 8u && bank[0].size() == 32u, "fixed LUT bank shape and repeatability",
        format("%.0f branches of %.0f", bank.size(), bank.empty() ? 0.0 : bank[0].size()));

  // the same figure from the analysis script, on the PA output rounded to int16
  const std::string path = dump_dir + "/pa_nodpd.iq16";
  const bool written = write_iq16(path, quantize(pa_out));
  const double scripted = written ? script_aclr(path) : std::nan("");
  const double own = aclr_db(to_complex(quantize(pa_out)));
  check(std::abs(scripted - own) < 0.2, "analyze.py ACLR agrees with this check",
        format("script %.2f dBc, own %.2f dBc", scripted, own));

#ifdef HMP_HAVE_ACTUATOR
  const hmp::ActResult act = hmp::run_actuator(params, test_x, bank, true, kGainOut, {});
  const double with_lut = aclr_db(pa.run(act.z, kBackoff));
  check(std::abs(with_lut - with_double) <= 2.0 && without - with_lut >= 15.0,
        "quantized LUT through the bit-exact actuator",
        format("%.2f dBc, improvement %.2f dB", with_lut, without - with_lut));
#else
  check(false, "quantized LUT through the bit-exact actuator", "hmp::run_actuator not built into this check");
#endif
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: signal_check ANALYZE_PY DUMP_DIR\n");
    return 2;
  }
  analyze_script = argv[1];
  dump_dir = argv[2];

  check_stimulus();
  check_pulse();
  check_pa_probe("default", 0.8, 1.3, 4.15);
  check_pa_probe("strong", 0.8, 1.6, 7.1);
  check_obs();

  // default scenario: one 18 MHz carrier, CFR to 8 dB, 6 dB back-off
  const hmp::PulseTable pulse = hmp::cfr_pulse({0.0}, {18e6});
  auto scenario = [&](int symbols, uint64_t seed) {
    const Signal carrier = upsample(to_complex(hmp::ofdm_carrier(1200, symbols, -14.0, seed)));
    const double thresh = hmp::cfr_threshold(8.0, std::sqrt(mean_power(carrier)));
    return cancel_peaks(cancel_peaks(carrier, pulse, thresh, 1), pulse, thresh, 1);
  };
  const Signal test_drive = scenario(14, 11);
  check_pa_ofdm(test_drive);
  check_dpd(scenario(8, 3), test_drive);

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
