#include <algorithm>
#include <atomic>
#include <cmath>
#include <complex>
#include <cstddef>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "hmp_adapt_ref.h"
#include "hmp_dpd_ref.h"
#include "hmp_model.h"
#include "hmp_pa.h"
#include "hmp_pulse.h"
#include "hmp_stimulus.h"

namespace {

using hmp::Iq;
using Values = std::map<std::string, double>;

// CFR target of the requirements and the margin kept by the chosen widths
constexpr double kPaprTarget = 8.0;
constexpr double kPaprTolerance = 0.3;
constexpr double kPaprMargin = 0.1;
constexpr double kEvmLimit = 4.0;
constexpr double kEvmMargin = 1.0;

// the pulses must not raise the adjacent-channel floor that the linearization tests measure under
constexpr double kAclrLoss = 0.5;

// linearization target and the margin to the double-precision actuator
constexpr double kImprovementTarget = 15.0;
constexpr double kDoubleMargin = 2.0;

constexpr size_t kCfrComposite = 120000;
constexpr size_t kThresholdComposite = 40000;
constexpr size_t kActComposite = 60000;
constexpr size_t kFitComposite = 40000;
constexpr size_t kSettle = 5000;

std::string analyze_script;
std::string dump_dir;
bool analysis_failed = false;

struct Scenario {
  const char* name;
  std::vector<double> offset;
  std::vector<double> bandwidth;
  int subcarriers;
  double rms_dbfs;
  uint64_t seed;
};

uint32_t nco_word(double offset_hz) {
  double turns = offset_hz / hmp::kCarrierRate;
  turns -= std::floor(turns);
  return static_cast<uint32_t>(std::llround(turns * 4294967296.0) & 0xFFFFFFFFll);
}

double rms(const std::vector<Iq>& x, size_t first) {
  double sum = 0.0;
  for (size_t n = first; n < x.size(); ++n) {
    sum += static_cast<double>(x[n].i) * x[n].i + static_cast<double>(x[n].q) * x[n].q;
  }
  return x.size() > first ? std::sqrt(sum / static_cast<double>(x.size() - first)) : 0.0;
}

// model carrier path and interpolator, the same seeds as the harness scenarios
std::vector<Iq> interp_stream(const Scenario& scenario, size_t composite, uint64_t seed_offset) {
  hmp::Params params;
  hmp::CarrierConfig config;
  std::vector<std::vector<Iq>> source;
  for (size_t carrier = 0; carrier < scenario.offset.size(); ++carrier) {
    const uint64_t seed = scenario.seed * 1000 + 7 * carrier + seed_offset;
    const int symbols = static_cast<int>((composite + hmp::kOfdmSymbolLength - 1) / hmp::kOfdmSymbolLength);
    source.push_back(hmp::ofdm_carrier(scenario.subcarriers, symbols, scenario.rms_dbfs, seed));
    config.enable[carrier] = true;
    config.freq[carrier] = nco_word(scenario.offset[carrier]);
  }
  hmp::CarrierModel carrier_model(params);
  hmp::InterpModel interp_model;
  carrier_model.commit(config);
  std::vector<Iq> out;
  out.reserve(5 * composite);
  for (size_t index = 0; index < composite; ++index) {
    hmp::SlotInput input;
    for (size_t carrier = 0; carrier < source.size(); ++carrier) {
      input.present[carrier] = true;
      input.sample[carrier] = source[carrier][index % source[carrier].size()];
    }
    for (const Iq& sample : interp_model.step(carrier_model.step(input))) {
      out.push_back(sample);
    }
  }
  return out;
}

std::vector<Iq> slice(const std::vector<Iq>& x, size_t first) {
  return std::vector<Iq>(x.begin() + static_cast<std::ptrdiff_t>(std::min(first, x.size())), x.end());
}

bool write_iq16(const std::string& path, const std::vector<Iq>& x) {
  std::ofstream file(path, std::ios::binary);
  for (const auto& sample : x) {
    const int16_t pair[2] = {static_cast<int16_t>(sample.i), static_cast<int16_t>(sample.q)};
    file.write(reinterpret_cast<const char*>(pair), sizeof pair);
  }
  return static_cast<bool>(file);
}

// runs the analysis script, a failed run marks the whole sweep failed
Values analyze(const std::string& arguments) {
  Values values;
  const std::string command = "python3 " + analyze_script + " " + arguments;
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe == nullptr) {
    analysis_failed = true;
    return values;
  }
  char line[256];
  while (std::fgets(line, sizeof line, pipe) != nullptr) {
    char key[64];
    double value = 0.0;
    if (std::sscanf(line, "%63s %lf", key, &value) == 2) {
      values[key] = value;
    }
  }
  if (pclose(pipe) != 0) {
    analysis_failed = true;
    values.clear();
  }
  return values;
}

std::string carrier_arguments(const Scenario& scenario) {
  std::string text;
  for (size_t carrier = 0; carrier < scenario.offset.size(); ++carrier) {
    char buffer[64];
    std::snprintf(buffer, sizeof buffer, " --carrier %.0f:%.0f", scenario.offset[carrier], scenario.bandwidth[carrier]);
    text += buffer;
  }
  return text;
}

std::vector<int> parse_list(const char* text) {
  std::vector<int> list;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    list.push_back(std::stoi(item));
  }
  return list;
}

const Scenario kOneCarrier{"one 18 MHz carrier", {0.0}, {18e6}, 1200, -13.0, 21};
const Scenario kTwoCarrier{"two 9 MHz carriers at +-6 MHz", {-6e6, 6e6}, {9e6, 9e6}, 600, -16.0, 22};

// CFR sweep

struct CfrCase {
  Scenario scenario;
  double level_db;  // drive relative to the test scenario
  std::vector<Iq> interp;
  uint32_t thresh = 0;
  hmp::PulseTable table{};
  std::string label;
};

CfrCase make_cfr_case(const Scenario& scenario, double level_db, const std::string& label) {
  CfrCase result;
  result.scenario = scenario;
  result.scenario.rms_dbfs += level_db;
  result.level_db = level_db;
  result.label = label;
  result.interp = interp_stream(result.scenario, kCfrComposite, 3);
  const std::vector<Iq> head(result.interp.begin(), result.interp.begin() + 5 * kThresholdComposite);
  result.thresh = hmp::cfr_threshold(kPaprTarget, rms(head, 1000));
  result.table = hmp::cfr_pulse(scenario.offset, scenario.bandwidth);
  write_iq16(dump_dir + "/" + label + "_interp.iq16", slice(result.interp, kSettle));
  return result;
}

struct CfrFigures {
  double papr = NAN;
  double evm = NAN;
  double aclr = NAN;
};

CfrFigures measure_cfr(const CfrCase& item, const hmp::CfrWidths& widths, int num_cpg) {
  hmp::Params params;
  params.num_cpg = num_cpg;
  hmp::CfrEvent event;
  event.config.enable = true;
  event.config.thresh = item.thresh;
  event.table_flip = true;
  event.table = item.table;
  std::vector<Iq> stream = item.interp;
  for (int stage = 0; stage < 2; ++stage) {
    stream = hmp::run_cfr_stage(params, stream, {event}, widths).out;
  }
  const std::string path = dump_dir + "/" + item.label + "_cfr2.iq16";
  CfrFigures figures;
  if (!write_iq16(path, slice(stream, kSettle))) {
    analysis_failed = true;
    return figures;
  }
  Values values = analyze("--in " + path + " --ref " + dump_dir + "/" + item.label + "_interp.iq16" +
                          carrier_arguments(item.scenario));
  if (values.count("ccdf_papr_db") && values.count("evm_pct") && values.count("aclr_db")) {
    figures.papr = values["ccdf_papr_db"];
    figures.evm = values["evm_pct"];
    figures.aclr = values["aclr_db"];
  } else {
    analysis_failed = true;
  }
  return figures;
}

bool cfr_holds(const CfrFigures& figures, const CfrFigures& full) {
  return std::fabs(figures.papr - kPaprTarget) <= kPaprTolerance - kPaprMargin &&
         figures.evm <= kEvmLimit - kEvmMargin && figures.aclr <= full.aclr + kAclrLoss;
}

int cfr_sweep(const std::vector<int>& taps, const std::vector<int>& amplitudes, bool grid,
              const std::vector<int>& generator_counts) {
  std::vector<CfrCase> cases;
  cases.push_back(make_cfr_case(kOneCarrier, 0.0, "one"));
  cases.push_back(make_cfr_case(kTwoCarrier, 0.0, "two"));
  cases.push_back(make_cfr_case(kOneCarrier, -12.0, "one_low"));

  std::printf("CFR widths: 0.01%% PAPR (dB), EVM (%%) and ACLR (dBc) at the stage-2 output, target %.1f dB within "
              "%.1f dB and EVM at most %.0f%%, held with margins of %.1f dB and %.0f%%, and ACLR at most %.1f dB above "
              "the 16-bit figure\n",
              kPaprTarget, kPaprTolerance, kEvmLimit, kPaprMargin, kEvmMargin, kAclrLoss);
  for (const CfrCase& item : cases) {
    std::printf("  %-8s %s, %.0f dBFS rms per carrier, threshold %u\n", item.label.c_str(), item.scenario.name,
                item.scenario.rms_dbfs, item.thresh);
  }

  std::vector<std::pair<int, int>> points;
  if (grid) {
    for (int tap : taps) {
      for (int amplitude : amplitudes) {
        points.emplace_back(tap, amplitude);
      }
    }
  } else {
    for (int tap : taps) {
      points.emplace_back(tap, 16);
    }
    for (int amplitude : amplitudes) {
      if (amplitude != 16) {
        points.emplace_back(16, amplitude);
      }
    }
    points.emplace_back(hmp::kCfrTapBits, hmp::kCfrAmplitudeBits);
  }

  bool specified_holds = true;
  for (const int num_cpg : generator_counts) {
    std::printf("NUM_CPG %d\n", num_cpg);
    std::vector<CfrFigures> full;
    for (const CfrCase& item : cases) {
      full.push_back(measure_cfr(item, hmp::CfrWidths{16, 16}, num_cpg));
    }
    std::printf("%4s %4s", "tap", "amp");
    for (const CfrCase& item : cases) {
      std::printf("  %8s %5s %7s", item.label.c_str(), "%", "dBc");
    }
    std::printf("  holds\n");

    for (const auto& [tap, amplitude] : points) {
      hmp::CfrWidths widths;
      widths.tap_bits = tap;
      widths.amplitude_bits = amplitude;
      std::printf("%4d %4d", tap, amplitude);
      bool holds = true;
      for (size_t index = 0; index < cases.size(); ++index) {
        const CfrFigures figures = measure_cfr(cases[index], widths, num_cpg);
        std::printf("  %8.2f %5.2f %7.2f", figures.papr, figures.evm, figures.aclr);
        holds = holds && cfr_holds(figures, full[index]);
      }
      const bool specified = tap == hmp::kCfrTapBits && amplitude == hmp::kCfrAmplitudeBits;
      std::printf("  %s%s\n", holds ? "yes" : "no", specified ? "  (specified)" : "");
      std::fflush(stdout);
      if (specified && !holds) {
        specified_holds = false;
        std::printf("FAIL: the specified widths (%d-bit taps, %d-bit amplitude) miss the target with its margin at "
                    "NUM_CPG %d\n",
                    hmp::kCfrTapBits, hmp::kCfrAmplitudeBits, num_cpg);
      }
    }
  }

  if (analysis_failed) {
    std::printf("FAIL: the analysis script did not run on every point\n");
    return 1;
  }
  if (!specified_holds) {
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

// predistorter sweep, on a copy of the actuator arithmetic with the LUT entry and fraction widths as
// parameters; at the specified widths it must match the model bit for bit

int log2_exact(int value) {
  int bits = 0;
  while ((1 << bits) < value) {
    ++bits;
  }
  return bits;
}

Iq interpolate(const hmp::Params& params, const std::vector<Iq>& lut, uint32_t r, int fraction_bits) {
  const int shift = 15 - log2_exact(params.lut_entries);
  const uint32_t step = 1u << shift;
  const uint32_t clamped = std::min<uint32_t>(r, static_cast<uint32_t>(params.lut_entries - 1) * step);
  const uint32_t index = std::min<uint32_t>(clamped >> shift, static_cast<uint32_t>(params.lut_entries - 2));
  const int64_t fraction = (static_cast<int64_t>(clamped) - static_cast<int64_t>(index) * step) >> (shift - fraction_bits);
  const Iq& low = lut[index];
  const Iq& high = lut[index + 1];
  Iq out;
  out.i = static_cast<int32_t>(low.i + hmp::round_shift((static_cast<int64_t>(high.i) - low.i) * fraction, fraction_bits));
  out.q = static_cast<int32_t>(low.q + hmp::round_shift((static_cast<int64_t>(high.q) - low.q) * fraction, fraction_bits));
  return out;
}

// branch sum v with entries of entry_bits and two integer bits; G_out is unity, so z = v
std::vector<Iq> actuate(const hmp::Params& params, const hmp::LutBank& bank, const std::vector<Iq>& in, int entry_bits,
                        int fraction_bits) {
  const int depth = params.mem_depth;
  std::vector<uint32_t> radius(in.size());
  for (size_t n = 0; n < in.size(); ++n) {
    radius[n] = hmp::magnitude(in[n]);
  }
  std::vector<Iq> v(in.size());
  for (size_t n = 0; n < in.size(); ++n) {
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int m = 0; m < depth && static_cast<size_t>(m) <= n; ++m) {
      const Iq& x = in[n - m];
      const Iq gain = interpolate(params, bank[m], radius[n - m], fraction_bits);
      sum_i += static_cast<int64_t>(x.i) * gain.i - static_cast<int64_t>(x.q) * gain.q;
      sum_q += static_cast<int64_t>(x.i) * gain.q + static_cast<int64_t>(x.q) * gain.i;
    }
    int64_t cross_i = 0;
    int64_t cross_q = 0;
    for (int j = 0; j < depth; ++j) {
      const uint32_t r = static_cast<size_t>(j) + 1 <= n ? radius[n - j - 1] : 0;
      const Iq gain = interpolate(params, bank[depth + j], r, fraction_bits);
      cross_i += gain.i;
      cross_q += gain.q;
    }
    const Iq& x = in[n];
    sum_i += x.i * cross_i - x.q * cross_q;
    sum_q += x.i * cross_q + x.q * cross_i;
    v[n].i = hmp::saturate(hmp::round_shift(sum_i, entry_bits - 2));
    v[n].q = hmp::saturate(hmp::round_shift(sum_q, entry_bits - 2));
  }
  return v;
}

// LUT of the coefficients at entry_bits, from the double-precision coefficients
hmp::LutBank entry_bank(const hmp::Params& params, const hmp::DpdCoefficients& coefficients, int entry_bits) {
  return hmp::dpd_lut(params, coefficients, entry_bits);
}

std::vector<Iq> pa_output(const hmp::PaModel& pa, const std::vector<Iq>& drive, double backoff_db) {
  std::vector<Iq> out;
  out.reserve(drive.size());
  for (const auto& value : pa.run(drive, backoff_db)) {
    Iq sample;
    sample.i = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.real() + 0.5))));
    sample.q = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.imag() + 0.5))));
    out.push_back(sample);
  }
  return out;
}

std::vector<Iq> pa_output_from(const hmp::PaModel& pa, const std::vector<Iq>& drive, uint64_t first) {
  std::vector<Iq> out;
  out.reserve(drive.size());
  for (const auto& value : pa.run(drive, 6.0, first)) {
    Iq sample;
    sample.i = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.real() + 0.5))));
    sample.q = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.imag() + 0.5))));
    out.push_back(sample);
  }
  return out;
}

double pa_aclr(const hmp::PaModel& pa, const std::vector<Iq>& drive, const std::string& name) {
  const std::string path = dump_dir + "/" + name + ".iq16";
  if (!write_iq16(path, slice(pa_output(pa, drive, 6.0), kSettle))) {
    analysis_failed = true;
    return NAN;
  }
  Values values = analyze("--in " + path + " --no-papr" + carrier_arguments(kOneCarrier));
  if (!values.count("aclr_db")) {
    analysis_failed = true;
    return NAN;
  }
  return values["aclr_db"];
}

std::vector<Iq> cfr_chain(const std::vector<Iq>& interp, uint32_t thresh, const hmp::Params& params = hmp::Params()) {
  hmp::CfrEvent event;
  event.config.enable = true;
  event.config.thresh = thresh;
  event.table_flip = true;
  event.table = hmp::cfr_pulse(kOneCarrier.offset, kOneCarrier.bandwidth);
  std::vector<Iq> stream = interp;
  for (int stage = 0; stage < 2; ++stage) {
    stream = hmp::run_cfr_stage(params, stream, {event}).out;
  }
  return stream;
}

int act_sweep(const std::vector<int>& entries, const std::vector<int>& fractions, bool grid,
              const std::vector<std::pair<int, int>>& builds) {
  Scenario scenario = kOneCarrier;
  scenario.seed = 11;

  // stage-2 stream of the measured run, and of the fit stimulus at the same threshold
  const std::vector<Iq> interp = interp_stream(scenario, kActComposite, 3);
  const std::vector<Iq> head(interp.begin(), interp.begin() + 5 * kThresholdComposite);
  const uint32_t thresh = hmp::cfr_threshold(kPaprTarget, rms(head, 1000));
  const std::vector<Iq> stage2 = cfr_chain(interp, thresh);
  const std::vector<Iq> fit_stream = cfr_chain(interp_stream(scenario, kFitComposite, 501), thresh);
  const double drive_rms = rms(fit_stream, 1000);

  std::printf("predistorter widths: ACLR (dBc) at the PA output, one 18 MHz carrier, 6 dB back-off, fixed LUT fitted "
              "offline; the quantized actuator must improve ACLR by %.0f dB and stay within %.0f dB of the "
              "double-precision actuator\n",
              kImprovementTarget, kDoubleMargin);

  bool ok = true;
  for (const auto& [lut_entries, mem_depth] : builds) {
    hmp::Params params;
    params.lut_entries = lut_entries;
    params.mem_depth = mem_depth;
    const int full_fraction = 15 - log2_exact(params.lut_entries);
    const int specified_fraction = hmp::lut_fraction_bits(params);
    std::printf("LUT_ENTRIES %d, MEM_DEPTH %d, specified fraction %d bits\n", params.lut_entries, params.mem_depth,
                specified_fraction);
    for (const char* pa_name : {"default", "strong"}) {
      hmp::PaModel pa(pa_name);
      pa.set_reference_rms(drive_rms);
      const hmp::DpdFit fit = hmp::fit_dpd(params, pa, fit_stream, 6.0, hmp::kUnityGain);
      if (!fit.converged) {
        std::printf("FAIL: the fixed LUT fit on PA %s did not converge: %s\n", pa_name, fit.failure.c_str());
        return 1;
      }

      // the copied arithmetic against the model at the specified widths
      const hmp::LutBank specified = entry_bank(params, fit.coefficients, hmp::kLutWidth);
      const hmp::ActResult model = hmp::run_actuator(params, stage2, specified, true, hmp::kUnityGain, {});
      const std::vector<Iq> copied = actuate(params, specified, stage2, hmp::kLutWidth, specified_fraction);
      if (copied != model.v || specified != fit.bank) {
        std::printf("FAIL: the sweep's actuator at %d-bit entries and a %d-bit fraction differs from the model\n",
                    hmp::kLutWidth, specified_fraction);
        return 1;
      }

      const double without = pa_aclr(pa, stage2, std::string("pa_") + pa_name + "_bypass");
      const double ideal = pa_aclr(
          pa, hmp::dpd_dac(hmp::dpd_actuate(params, fit.coefficients, stage2), hmp::kUnityGain),
          std::string("pa_") + pa_name + "_double");
      std::printf("  PA %s: %.2f dBc without predistortion, %.2f dBc with the double-precision actuator\n", pa_name,
                  without, ideal);
      std::printf("%6s %9s %9s %12s %10s  holds\n", "entry", "fraction", "ACLR", "improvement", "to double");

      std::vector<std::pair<int, int>> points;
      for (int entry : entries) {
        if (grid) {
          for (int fraction : fractions) {
            points.emplace_back(entry, fraction);
          }
        } else {
          points.emplace_back(entry, full_fraction);
        }
      }
      for (int fraction : fractions) {
        if (!grid && fraction != full_fraction) {
          points.emplace_back(16, fraction);
        }
      }
      if (!grid) {
        points.emplace_back(hmp::kLutWidth, specified_fraction);
      }
      for (const auto& [entry, fraction] : points) {
        const hmp::LutBank bank = entry_bank(params, fit.coefficients, entry);
        const double aclr = pa_aclr(pa, actuate(params, bank, stage2, entry, std::min(fraction, full_fraction)),
                                    std::string("pa_") + pa_name);
        const bool holds = without - aclr >= kImprovementTarget && aclr - ideal <= kDoubleMargin;
        const bool specified = entry == hmp::kLutWidth && fraction == specified_fraction;
        std::printf("%6d %9d %9.2f %12.2f %10.2f  %s%s\n", entry, fraction, aclr, without - aclr, aclr - ideal,
                    holds ? "yes" : "no", specified ? "  (specified)" : "");
        std::fflush(stdout);
        if (specified && !holds) {
          std::printf("FAIL: the specified widths (%d-bit entries, %d-bit fraction) miss the target with its margin on "
                      "PA %s\n",
                      hmp::kLutWidth, specified_fraction, pa_name);
          ok = false;
        }
      }
    }
  }
  if (analysis_failed) {
    std::printf("FAIL: the analysis script did not run on every point\n");
    ok = false;
  }
  std::printf("%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}


// LUT hold margin sweep: the double-precision adaptation model on its own captures, each capture moved by a few
// and by a few hundred cycles, for every margin and without a hold

constexpr double kSpreadLimit = 0.5;
constexpr size_t kHoldLead = 6000;
constexpr size_t kHoldSpacing = 6000;
constexpr size_t kHoldMeasure = 60000;
constexpr size_t kHoldMeasureDelay = 4096;
constexpr uint32_t kGainBound = 0x8000;
// the harness default of 1 LSB at the observation port over its gain of about 0.2
constexpr double kObservationNoise = 5.0;

struct HoldBuild {
  const char* name;
  int lut_entries;
  int mem_depth;
  int num_cpg;
  int capture_len;
  int iterations;
};

const HoldBuild kHoldBuilds[] = {
    {"default", 32, 4, 4, 4096, 6},
    {"min", 16, 2, 2, 1024, 6},
    {"mid", 32, 3, 4, 2048, 3},
};

struct HoldRun {
  std::string model_path;
  std::string lut_path;
  int rejects = 0;
  double model_aclr = NAN;
  double lut_aclr = NAN;
};

std::vector<hmp::FixedCoef> fixed_coefficients(const hmp::DpdCoefficients& coefficients) {
  std::vector<hmp::FixedCoef> out;
  for (const auto& value : coefficients) {
    const auto component = [](double part) {
      return static_cast<int32_t>(std::clamp(std::floor(part * 16777216.0 + 0.5), -2147483648.0, 2147483647.0));
    };
    out.push_back({component(value.real()), component(value.imag())});
  }
  return out;
}

// ACLR of every file in one run of the analysis script
bool aclr_batch(std::vector<HoldRun*>& runs, const std::string& list_path) {
  std::ofstream list(list_path);
  for (const HoldRun* run : runs) {
    list << run->model_path << "\n" << run->lut_path << "\n";
  }
  list.close();
  const std::string command = "python3 " + analyze_script + " --aclr-list " + list_path + carrier_arguments(kOneCarrier);
  FILE* pipe = popen(command.c_str(), "r");
  if (pipe == nullptr) return false;
  std::map<std::string, double> values;
  char line[1024];
  while (std::fgets(line, sizeof line, pipe) != nullptr) {
    char path[900];
    double value = 0.0;
    if (std::sscanf(line, "aclr %899s %lf", path, &value) == 2) values[path] = value;
  }
  if (pclose(pipe) != 0) return false;
  for (HoldRun* run : runs) {
    if (!values.count(run->model_path) || !values.count(run->lut_path)) return false;
    run->model_aclr = values[run->model_path];
    run->lut_aclr = values[run->lut_path];
  }
  return true;
}

int hold_sweep(const std::vector<int>& margins, const std::vector<int>& seeds, const std::vector<int>& offsets,
               const std::vector<int>& drives, int jobs_count) {
  std::printf("LUT hold margin: double-precision adaptation at 6 dB back-off, one 18 MHz carrier, CFR at 8.0 dB, "
              "captures moved by");
  for (int offset : offsets) std::printf(" %d", offset);
  std::printf(" cycles, seeds");
  for (int seed : seeds) std::printf(" %d", seed);
  std::printf("\nspread is the ACLR range over the capture offsets, added the range of the ACLR less that of the "
              "model without a hold at the same offset, LUT the range of the LUT built from each final c_cur by the "
              "fixed-point rule, and to none the largest ACLR loss against the model without a hold; a margin holds "
              "when its added spread stays below %.1f dB, every run improves ACLR by %.0f dB, and no iteration's LUT "
              "build (c_cur at 24 fractional bits) overflows or exceeds GAIN_BOUND 2.0\n",
              kSpreadLimit, kImprovementTarget);

  const int kinds = static_cast<int>(margins.size()) + 1;  // the last kind holds nowhere
  struct Figures {
    std::map<std::string, double> build_spread;
    double spread = 0.0;
    double added = 0.0;
    double lut_spread = 0.0;
    double distance = -INFINITY;
    double worst_improvement = INFINITY;
    int rejects = 0;
  };
  std::vector<Figures> worst(static_cast<size_t>(kinds));
  std::printf("%-8s %-7s %5s %5s  %-7s %8s %8s %8s %8s %8s %8s %4s\n", "build", "PA", "dBFS", "seed", "margin",
              "bypass", "worst", "spread", "added", "LUT", "to none", "rej");

  for (const HoldBuild& build : kHoldBuilds) {
    hmp::Params params;
    params.lut_entries = build.lut_entries;
    params.mem_depth = build.mem_depth;
    params.num_cpg = build.num_cpg;
    params.capture_len = build.capture_len;
    const size_t capture = static_cast<size_t>(build.capture_len);
    const size_t last_start = kHoldLead + static_cast<size_t>(build.iterations - 1) * (capture + kHoldSpacing) +
                              2 * static_cast<size_t>(*std::max_element(offsets.begin(), offsets.end()));
    const size_t measure_first = last_start + capture + kHoldMeasureDelay;
    const size_t length = measure_first + kHoldMeasure;

    for (int drive : drives) {
      for (int seed : seeds) {
        Scenario scenario = kOneCarrier;
        scenario.rms_dbfs = drive;
        scenario.seed = static_cast<uint64_t>(seed);
        const std::vector<Iq> interp = interp_stream(scenario, length / 5 + 64, 3);
        const std::vector<Iq> head(interp.begin(), interp.begin() + 5 * 12000);
        const uint32_t thresh = hmp::cfr_threshold(kPaprTarget, rms(head, 1000));
        const std::vector<Iq> x = cfr_chain(interp, thresh, params);
        const double drive_rms = rms(x, 1000);

        for (const char* pa_name : {"default", "strong"}) {
          hmp::PaModel pa(pa_name);
          pa.set_reference_rms(drive_rms);
          const size_t lead = measure_first - 64;
          const std::vector<Iq> window(x.begin() + static_cast<std::ptrdiff_t>(lead),
                                       x.begin() + static_cast<std::ptrdiff_t>(length));
          HoldRun bypass_run;
          bypass_run.model_path = dump_dir + "/hold_bypass.iq16";
          bypass_run.lut_path = bypass_run.model_path;
          if (!write_iq16(bypass_run.model_path, slice(pa_output_from(pa, window, lead), 64))) analysis_failed = true;

          std::vector<std::vector<HoldRun>> runs(static_cast<size_t>(kinds), std::vector<HoldRun>(offsets.size()));
          // every margin and offset of this case on its own thread
          std::vector<std::pair<int, size_t>> jobs;
          for (int kind = 0; kind < kinds; ++kind) {
            for (size_t which = 0; which < offsets.size(); ++which) jobs.emplace_back(kind, which);
          }
          std::atomic<size_t> next{0};
          std::atomic<bool> written{true};
          const auto worker = [&]() {
            for (size_t job = next++; job < jobs.size(); job = next++) {
              const auto [kind, which] = jobs[job];
              const int eighths = kind < static_cast<int>(margins.size()) ? margins[static_cast<size_t>(kind)] : -1;
              std::vector<uint64_t> starts;
              for (int iteration = 0; iteration < build.iterations; ++iteration) {
                starts.push_back(kHoldLead + static_cast<size_t>(iteration) * (capture + kHoldSpacing) +
                                 2 * static_cast<size_t>(offsets[which]));
              }
              hmp::AdaptRefConfig config;
              config.params = params;
              config.mu = 0.75;
              config.noise_rms = kObservationNoise;
              config.seed = static_cast<uint64_t>(seed) * 101 + 7;
              config.hold_eighths = eighths;
              const hmp::AdaptRefResult result =
                  hmp::adapt_reference(config, pa, x, starts, hmp::identity_coefficients(params));
              HoldRun& run = runs[static_cast<size_t>(kind)][which];

              // the LUT build of every iteration's c_cur, held at the integer peak as the chip does
              hmp::LutBank bank;
              for (size_t iteration = 0; iteration < result.coefficients.size(); ++iteration) {
                const hmp::LutBuildResult built =
                    hmp::lut_build(params, fixed_coefficients(result.coefficients[iteration]), kGainBound,
                                   eighths >= 0 ? static_cast<int64_t>(result.capture_peak[iteration]) : -1,
                                   std::max(eighths, 0));
                run.rejects += built.overflow || built.over_bound;
                bank = built.bank;
              }

              const std::string stem = dump_dir + "/hold_" + std::to_string(kind) + "_" + std::to_string(which);
              run.model_path = stem + "_model.iq16";
              run.lut_path = stem + "_lut.iq16";
              const std::vector<Iq> model_out = hmp::reference_pa_output(
                  params, pa, result.coefficients.back(), x, measure_first, length, hmp::kUnityGain, 6.0,
                  result.hold.back());
              const hmp::ActResult actuated = hmp::run_actuator(params, window, bank, true, hmp::kUnityGain, {});
              const std::vector<Iq> lut_out = slice(pa_output_from(pa, actuated.z, lead), 64);
              if (!write_iq16(run.model_path, model_out) || !write_iq16(run.lut_path, lut_out)) written = false;
            }
          };
          std::vector<std::thread> threads;
          for (int thread = 0; thread < jobs_count; ++thread) threads.emplace_back(worker);
          for (auto& thread : threads) thread.join();
          if (!written) analysis_failed = true;
          std::vector<HoldRun*> all = {&bypass_run};
          for (auto& kind_runs : runs) {
            for (auto& run : kind_runs) all.push_back(&run);
          }
          if (!aclr_batch(all, dump_dir + "/hold_list.txt")) {
            std::printf("FAIL: the analysis script did not measure every hold run\n");
            return 1;
          }
          const double bypass = bypass_run.model_aclr;

          for (int kind = 0; kind < kinds; ++kind) {
            Figures& figures = worst[static_cast<size_t>(kind)];
            double low = INFINITY, high = -INFINITY, lut_low = INFINITY, lut_high = -INFINITY, distance = -INFINITY;
            double added_low = INFINITY, added_high = -INFINITY;
            int rejects = 0;
            for (size_t which = 0; which < offsets.size(); ++which) {
              const HoldRun& run = runs[static_cast<size_t>(kind)][which];
              const double to_none = run.model_aclr - runs.back()[which].model_aclr;
              added_low = std::min(added_low, to_none);
              added_high = std::max(added_high, to_none);
              low = std::min(low, run.model_aclr);
              high = std::max(high, run.model_aclr);
              lut_low = std::min(lut_low, run.lut_aclr);
              lut_high = std::max(lut_high, run.lut_aclr);
              distance = std::max(distance, to_none);
              rejects += run.rejects;
            }
            figures.spread = std::max(figures.spread, high - low);
            figures.build_spread[build.name] = std::max(figures.build_spread[build.name], high - low);
            figures.added = std::max(figures.added, added_high - added_low);
            figures.lut_spread = std::max(figures.lut_spread, lut_high - lut_low);
            figures.distance = std::max(figures.distance, distance);
            figures.worst_improvement = std::min(figures.worst_improvement, bypass - high);
            figures.rejects += rejects;
            const std::string label =
                kind < static_cast<int>(margins.size()) ? std::to_string(margins[static_cast<size_t>(kind)]) + "/8" : "none";
            std::printf("%-8s %-7s %5d %5d  %-7s %8.2f %8.2f %8.2f %8.2f %8.2f %8.2f %4d\n", build.name, pa_name, drive,
                        seed, label.c_str(), bypass, high, high - low, added_high - added_low, lut_high - lut_low,
                        distance, rejects);
          }
          std::fflush(stdout);
        }
      }
    }
  }

  // the hold must not add to the spread that the captures themselves cause without it
  std::printf("\nper margin, worst over every build, PA, drive and seed (dB):\n");
  std::printf("%-7s %8s %8s %8s %8s %8s %8s %8s %12s %8s  holds\n", "margin", "default", "min", "mid", "spread",
              "added", "LUT", "to none", "improvement", "rejects");
  int chosen = -1;
  for (int kind = 0; kind < kinds; ++kind) {
    Figures& figures = worst[static_cast<size_t>(kind)];
    const bool margin = kind < static_cast<int>(margins.size());
    const bool holds = margin && figures.added < kSpreadLimit && figures.worst_improvement >= kImprovementTarget &&
                       figures.rejects == 0;
    if (holds && chosen < 0) chosen = margins[static_cast<size_t>(kind)];
    const std::string label = margin ? std::to_string(margins[static_cast<size_t>(kind)]) + "/8" : "none";
    std::printf("%-7s %8.2f %8.2f %8.2f %8.2f %8.2f %8.2f %8.2f %12.2f %8d  %s\n", label.c_str(),
                figures.build_spread["default"], figures.build_spread["min"], figures.build_spread["mid"],
                figures.spread, figures.added, figures.lut_spread, figures.distance, figures.worst_improvement,
                figures.rejects, margin ? (holds ? "yes" : "no") : "-");
  }
  if (analysis_failed) {
    std::printf("FAIL: the analysis script did not run on every point\n");
    return 1;
  }
  if (chosen < 0) {
    std::printf("FAIL: no margin keeps its added ACLR spread below %.1f dB with every run adapted and no build "
                "rejected\n",
                kSpreadLimit);
    return 1;
  }
  std::printf("smallest margin that holds: %d/8 (LUT_HOLD_MARGIN_EIGHTHS %d in the model)\n", chosen,
              hmp::kLutHoldMarginEighths);
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 4) {
    std::fprintf(stderr,
                 "usage: width_check ANALYZE_SCRIPT DUMP_DIR cfr|cfr-grid|act|act-grid [tap or entry widths] "
                 "[amplitude or fraction widths] [NUM_CPG of the cfr builds, or LUT_ENTRIES,MEM_DEPTH pairs of the "
                 "act builds]\n"
                 "       width_check ANALYZE_SCRIPT DUMP_DIR hold [margins in eighths] [seeds] [capture offsets in "
                 "cycles] [drives in dBFS] [threads]\n");
    return 2;
  }
  analyze_script = argv[1];
  dump_dir = argv[2];
  const std::string mode = argv[3];
  if (mode == "cfr" || mode == "cfr-grid") {
    const std::vector<int> taps = parse_list(argc > 4 ? argv[4] : "16,14,13,12,11,10,9,8");
    const std::vector<int> amplitudes = parse_list(argc > 5 ? argv[5] : "16,14,13,12,11,10,9,8");
    const std::vector<int> generator_counts = parse_list(argc > 6 ? argv[6] : "4");
    return cfr_sweep(taps, amplitudes, mode == "cfr-grid", generator_counts);
  }
  if (mode == "act" || mode == "act-grid") {
    const std::vector<int> entries = parse_list(argc > 4 ? argv[4] : "16,15,14,13,12,11,10");
    const std::vector<int> fractions = parse_list(argc > 5 ? argv[5] : "10,9,8,7,6,5,4");
    const std::vector<int> sizes = parse_list(argc > 6 ? argv[6] : "32,4");
    std::vector<std::pair<int, int>> builds;
    for (size_t index = 0; index + 1 < sizes.size(); index += 2) {
      builds.emplace_back(sizes[index], sizes[index + 1]);
    }
    return act_sweep(entries, fractions, mode == "act-grid", builds);
  }
  if (mode == "hold") {
    return hold_sweep(parse_list(argc > 4 ? argv[4] : "2,3,4,6,8"), parse_list(argc > 5 ? argv[5] : "11,12,13,14,15"),
                      parse_list(argc > 6 ? argv[6] : "0,3,150,400"), parse_list(argc > 7 ? argv[7] : "-10,-13,-20"),
                      std::max(1, argc > 8 ? std::atoi(argv[8]) : 3));
  }
  std::fprintf(stderr, "unknown mode %s\n", mode.c_str());
  return 2;
}
