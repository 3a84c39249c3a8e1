#include <algorithm>
#include <cmath>
#include <complex>
#include <cstddef>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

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

CfrFigures measure_cfr(const CfrCase& item, const hmp::CfrWidths& widths) {
  hmp::Params params;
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

int cfr_sweep(const std::vector<int>& taps, const std::vector<int>& amplitudes, bool grid) {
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
  std::vector<CfrFigures> full;
  for (const CfrCase& item : cases) {
    full.push_back(measure_cfr(item, hmp::CfrWidths{16, 16}));
  }
  std::printf("%4s %4s", "tap", "amp");
  for (const CfrCase& item : cases) {
    std::printf("  %8s %5s %7s", item.label.c_str(), "%", "dBc");
  }
  std::printf("  holds\n");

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

  bool specified_holds = false;
  bool specified_seen = false;
  for (const auto& [tap, amplitude] : points) {
    hmp::CfrWidths widths;
    widths.tap_bits = tap;
    widths.amplitude_bits = amplitude;
    std::printf("%4d %4d", tap, amplitude);
    bool holds = true;
    for (size_t index = 0; index < cases.size(); ++index) {
      const CfrFigures figures = measure_cfr(cases[index], widths);
      std::printf("  %8.2f %5.2f %7.2f", figures.papr, figures.evm, figures.aclr);
      holds = holds && cfr_holds(figures, full[index]);
    }
    const bool specified = tap == hmp::kCfrTapBits && amplitude == hmp::kCfrAmplitudeBits;
    std::printf("  %s%s\n", holds ? "yes" : "no", specified ? "  (specified)" : "");
    std::fflush(stdout);
    if (specified) {
      specified_seen = true;
      specified_holds = holds;
    }
  }

  if (analysis_failed) {
    std::printf("FAIL: the analysis script did not run on every point\n");
    return 1;
  }
  if (specified_seen && !specified_holds) {
    std::printf("FAIL: the specified widths (%d-bit taps, %d-bit amplitude) miss the target with its margin\n",
                hmp::kCfrTapBits, hmp::kCfrAmplitudeBits);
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

std::vector<Iq> cfr_chain(const std::vector<Iq>& interp, uint32_t thresh) {
  hmp::Params params;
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

}  // namespace

int main(int argc, char** argv) {
  if (argc < 4) {
    std::fprintf(stderr,
                 "usage: width_check ANALYZE_SCRIPT DUMP_DIR cfr|cfr-grid|act|act-grid [tap or entry widths] "
                 "[amplitude or fraction widths] [LUT_ENTRIES,MEM_DEPTH pairs of the act builds]\n");
    return 2;
  }
  analyze_script = argv[1];
  dump_dir = argv[2];
  const std::string mode = argv[3];
  if (mode == "cfr" || mode == "cfr-grid") {
    const std::vector<int> taps = parse_list(argc > 4 ? argv[4] : "16,14,13,12,11,10,9,8");
    const std::vector<int> amplitudes = parse_list(argc > 5 ? argv[5] : "16,14,13,12,11,10,9,8");
    return cfr_sweep(taps, amplitudes, mode == "cfr-grid");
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
  std::fprintf(stderr, "unknown mode %s\n", mode.c_str());
  return 2;
}
