#include "scenarios.h"

#include <algorithm>
#include <cmath>
#include <sys/stat.h>

#include "check.h"
#include "companion.h"
#include "hmp_regs.h"
#include "signals.h"

#include "hmp_dpd_ref.h"
#include "hmp_pa.h"

namespace sim {

FinalCounts drain_counts(Context& context, bool guard_counts) {
  Firmware& firmware = context.firmware;
  firmware.set_carrier_enable(0);
  firmware.commit();
  firmware.wait_commit();
  context.bench.run(3000);

  FinalCounts counts;
  counts.valid = true;
  counts.underflow[0] = firmware.read(HMP_UNDERFLOW0);
  counts.underflow[1] = firmware.read(HMP_UNDERFLOW1);
  counts.clips[0] = firmware.read(HMP_CFR1_CLIP_COUNT);
  counts.clips[1] = firmware.read(HMP_CFR2_CLIP_COUNT);
  counts.dac_saturated = firmware.read(HMP_DAC_SAT_COUNT);
  if (guard_counts) {
    counts.guard_valid = true;
    counts.guard_trips = firmware.read(HMP_GUARD_TRIP_COUNT);
  }
  return counts;
}

std::string run_directory(const Options& options) {
  if (options.dump.empty()) {
    std::string root = repository_root();
    mkdir((root + "/build").c_str(), 0755);
    mkdir((root + "/build/sim").c_str(), 0755);
    mkdir((root + "/build/sim/run").c_str(), 0755);
  }
  std::string directory = adaptation_directory(options);
  mkdir(directory.c_str(), 0755);
  return directory;
}

std::vector<hmp::Iq> slice(const std::vector<hmp::Iq>& stream, uint64_t first, uint64_t end) {
  first = std::min<uint64_t>(first, stream.size());
  end = std::min<uint64_t>(end, stream.size());
  return std::vector<hmp::Iq>(stream.begin() + first, stream.begin() + end);
}

bool analyze(const std::string& label, const std::string& arguments, std::map<std::string, double>& values) {
  std::string output;
  int status = run_script("dv/scripts/analyze.py", arguments, values, output);
  bool complete = values.count("aclr_db") && values.count("ccdf_papr_db");
  if (!checks().expect(status == 0 && complete, "analysis",
                       format("analyze.py on %s exited with %d: %s", label.c_str(), status, output.c_str()))) {
    return false;
  }
  std::string text = label + ":";
  for (const auto& [key, value] : values) text += format(" %s %.2f", key.c_str(), value);
  checks().note(text);
  return true;
}

namespace {

struct Plan {
  int carriers = 1;
  double offset[2] = {0.0, 0.0};
  double bandwidth[2] = {18e6, 18e6};
  int subcarriers[2] = {1200, 1200};
  double rms_dbfs = -13.0;
  bool ofdm = true;
  double gap_probability = 0.0;
  int gap_max = 0;
  bool cfr = true;
  double papr_db = 8.0;
  int32_t gain[2] = {hmp::kUnityGain, hmp::kUnityGain};
};

Plan one_carrier_plan(const Context& context) {
  Plan plan;
  plan.papr_db = context.options.cfr_papr_set ? context.options.cfr_papr_db : 8.0;
  return plan;
}

Plan two_carrier_plan(const Context& context) {
  Plan plan = one_carrier_plan(context);
  plan.carriers = std::min(2, context.params.num_carriers);
  plan.offset[0] = -6e6;
  plan.offset[1] = 6e6;
  plan.bandwidth[0] = plan.bandwidth[1] = 9e6;
  plan.subcarriers[0] = plan.subcarriers[1] = 600;
  plan.rms_dbfs = -16.0;
  return plan;
}

struct Traffic {
  std::vector<hmp::Iq> source[2];
  std::vector<hmp::Iq> interp;  // model interpolator output of the sources with both carriers present
  double interp_rms = 0.0;
  uint32_t threshold = 0xFFFF;
  uint64_t first_composite = 0;
  bool retuned = false;
};

// a retune placed by --at also gets the traffic after it
int64_t run_length(const Context& context, int64_t fallback) {
  if (context.options.samples > 0) return context.options.samples;
  if (context.options.retune >= 0 && context.options.at >= 0) return std::max(fallback, context.options.at + fallback / 2);
  return fallback;
}

void start(Context& context) {
  context.bench.reset(8);
  context.firmware.check_identity(context.options.params_text);
  context.firmware.write(HMP_IRQ_ENABLE, 0xFF);
  context.firmware.irq_enable = 0xFF;
}

hmp::CarrierConfig carrier_config(const Plan& plan) {
  hmp::CarrierConfig config;
  for (int carrier = 0; carrier < plan.carriers; carrier++) {
    config.enable[carrier] = true;
    config.freq[carrier] = nco_word(plan.offset[carrier]);
    config.gain[carrier] = plan.gain[carrier];
  }
  return config;
}

// model carrier path and interpolator over the first `count` composite samples, every slot present
std::vector<hmp::Iq> model_interp(const Context& context, const Plan& plan, const std::vector<hmp::Iq>* source,
                                  size_t count) {
  hmp::CarrierModel carrier_model(context.params);
  hmp::InterpModel interp_model;
  carrier_model.commit(carrier_config(plan));
  std::vector<hmp::Iq> out;
  out.reserve(5 * count);
  for (size_t index = 0; index < count; index++) {
    hmp::SlotInput input;
    for (int carrier = 0; carrier < plan.carriers; carrier++) {
      input.present[carrier] = true;
      input.sample[carrier] = source[carrier][index % source[carrier].size()];
    }
    for (const hmp::Iq& sample : interp_model.step(carrier_model.step(input))) out.push_back(sample);
  }
  return out;
}

std::vector<hmp::Iq> carrier_source(const Plan& plan, int carrier, size_t length, uint64_t seed) {
  if (plan.ofdm) return ofdm(plan.subcarriers[carrier], length, plan.rms_dbfs, seed);
  return noise_carrier(length, plan.rms_dbfs, seed);
}

// stimulus, and the level it gives at the CFR input from the model's own carrier path and interpolator
Traffic make_traffic(Context& context, const Plan& plan, int64_t composite_samples) {
  Traffic traffic;
  for (int carrier = 0; carrier < plan.carriers; carrier++) {
    uint64_t seed = context.options.seed * 1000 + 7 * carrier + 3;
    size_t length = static_cast<size_t>(composite_samples) + 4096;
    traffic.source[carrier] = carrier_source(plan, carrier, length, seed);
    context.bench.carrier[carrier].set_source(traffic.source[carrier]);
    context.bench.carrier[carrier].set_gaps(plan.gap_probability, plan.gap_max);
  }

  size_t count = std::min<size_t>(40000, static_cast<size_t>(composite_samples));
  traffic.interp = model_interp(context, plan, traffic.source, count);
  traffic.interp_rms = rms(traffic.interp, 1000);
  traffic.threshold = make_threshold(plan.papr_db, traffic.interp_rms);
  checks().note(format("stimulus: %s, %d carrier(s), rms at the CFR input %.1f LSB, threshold %u for %.2f dB",
                       plan.ofdm ? "64-QAM OFDM" : "seeded complex noise", plan.carriers, traffic.interp_rms,
                       traffic.threshold, plan.papr_db));
  return traffic;
}

hmp::PulseTable plan_pulse(const Plan& plan, const double* offsets) {
  std::vector<double> offset_list;
  std::vector<double> width_list;
  for (int carrier = 0; carrier < plan.carriers; carrier++) {
    offset_list.push_back(offsets[carrier]);
    width_list.push_back(plan.bandwidth[carrier]);
  }
  return make_pulse(offset_list, width_list);
}

void load_pulses(Context& context, const Plan& plan, const double* offsets) {
  hmp::PulseTable pulse = plan_pulse(plan, offsets);
  checks().expect(pulse[hmp::kPulseCenter].i == 32767 && pulse[hmp::kPulseCenter].q == 0, "stimulus",
                  "the pulse routine's centre tap is not real 32767");
  context.firmware.load_pulse(0, pulse);
  context.firmware.load_pulse(1, pulse);
}

void configure(Context& context, const Plan& plan, Traffic& traffic) {
  Firmware& firmware = context.firmware;
  for (int carrier = 0; carrier < plan.carriers; carrier++) {
    firmware.set_carrier(carrier, nco_word(plan.offset[carrier]), plan.gain[carrier]);
  }
  if (plan.cfr) {
    load_pulses(context, plan, plan.offset);
    firmware.set_cfr(3, traffic.threshold, traffic.threshold);
  }
  firmware.set_carrier_enable(plan.carriers == 2 ? 3u : 1u);
  firmware.commit();
  firmware.wait_commit();
  traffic.first_composite = context.bench.commits().back().commit.composite_index;
}

// reset, then traffic of `length` composite samples with the plan's registers written
Traffic start_traffic(Context& context, const Plan& plan, int64_t length) {
  start(context);
  Traffic traffic = make_traffic(context, plan, length);
  configure(context, plan, traffic);
  return traffic;
}

// traffic again after a reset in mid-run, every interrupt enabled
Traffic restart_traffic(Context& again, const Plan& plan, int64_t length) {
  again.firmware.write(HMP_IRQ_ENABLE, 0xFF);
  again.firmware.irq_enable = 0xFF;
  Traffic traffic = make_traffic(again, plan, length);
  configure(again, plan, traffic);
  return traffic;
}

// one noise carrier with CFR off
Plan noise_plan(const Context& context) {
  Plan plan = one_carrier_plan(context);
  plan.ofdm = false;
  plan.cfr = false;
  return plan;
}

void retune(Context& context, const Plan& plan, Traffic& traffic) {
  int carrier = context.options.retune;
  if (carrier >= plan.carriers) {
    checks().miss("options", format("--retune %d names a carrier that this scenario does not run", carrier));
    traffic.retuned = true;
    return;
  }
  double offsets[2] = {plan.offset[0], plan.offset[1]};
  // 1.5 MHz keeps one 18 MHz carrier at 0 Hz, or two 9 MHz carriers moved inward, within the composite limit
  double step = offsets[carrier] <= 0.0 ? 1.5e6 : -1.5e6;
  offsets[carrier] += step;
  checks().note(format("retune: carrier %d to %.2f MHz at composite sample %llu", carrier, offsets[carrier] / 1e6,
                       static_cast<unsigned long long>(context.bench.slots.size())));
  context.firmware.set_carrier(carrier, nco_word(offsets[carrier]), plan.gain[carrier]);
  if (plan.cfr) load_pulses(context, plan, offsets);
  context.firmware.commit();
  context.firmware.wait_commit();
  traffic.retuned = true;
}

// runs traffic up to a composite sample count, with the retune of --retune and --at on the way
void run_to(Context& context, const Plan& plan, Traffic& traffic, uint64_t composite) {
  while (context.bench.slots.size() < composite) {
    if (context.options.retune >= 0 && !traffic.retuned) {
      uint64_t at = context.options.at >= 0 ? static_cast<uint64_t>(context.options.at) : composite / 2;
      if (context.bench.slots.size() >= at) {
        retune(context, plan, traffic);
        continue;
      }
    }
    context.bench.run(50);
  }
}

void check_irq_bit(uint32_t irq, uint32_t bit, bool expected, const char* name) {
  checks().expect(((irq & bit) != 0) == expected, "irq",
                  format("IRQ_STATUS 0x%08x: %s expected %s", irq, name, expected ? "set" : "clear"));
}

// carriers off at a commit, the chain drains, then counters, every scoreboard and the interrupt bits
Expected finish(Context& context, bool guard_counts = false) {
  Firmware& firmware = context.firmware;
  FinalCounts counts = drain_counts(context, guard_counts);
  uint32_t irq = firmware.read(HMP_IRQ_STATUS);
  bool irq_line = context.bench.irq_now();
  context.bench.step();
  irq_line |= context.bench.irq_now();
  checks().expect(irq_line == ((irq & firmware.irq_enable) != 0), "irq",
                  format("irq output %d while IRQ_STATUS 0x%08x and IRQ_ENABLE 0x%08x", irq_line, irq,
                         firmware.irq_enable));

  Expected expected = context.scoreboard.check(counts);
  if (!context.options.dump.empty()) context.scoreboard.dump(context.options.dump, expected);
  check_irq_bit(irq, HMP_IRQ_UNDERFLOW,
                context.bench.expected_underflow[0] + context.bench.expected_underflow[1] > 0, "UNDERFLOW");
  check_irq_bit(irq, HMP_IRQ_CFR_CLIP, expected.chain.clips[0] + expected.chain.clips[1] > 0, "CFR_CLIP");
  check_irq_bit(irq, HMP_IRQ_DAC_SAT, expected.act.saturated > 0, "DAC_SAT");
  if (guard_counts) check_irq_bit(irq, HMP_IRQ_GUARD_TRIP, expected.guard_trips > 0, "GUARD_TRIP");
  checks().note(format("counts: underflow %u %u, hard clips %u %u, saturated %u", counts.underflow[0],
                       counts.underflow[1], counts.clips[0], counts.clips[1], counts.dac_saturated));
  return expected;
}

// fixed LUT fitted offline against the PA model, and the drive scale of every PA run in the scenario
struct FixedLut {
  hmp::DpdFit fit;
  double drive_rms = 0.0;
};

constexpr size_t kFitComposite = 40000;

// The fit runs on the model's stage-2 output, because the interpolator output still holds the peaks that CFR
// removes and they push the fit past full scale until it diverges. The stimulus is a realization of its own, so
// the measured run is not part of the fit.
FixedLut fixed_lut(const Context& context, const Plan& plan, const Traffic& traffic) {
  std::vector<hmp::Iq> source[2];
  for (int carrier = 0; carrier < plan.carriers; carrier++) {
    uint64_t seed = context.options.seed * 1000 + 7 * carrier + 501;
    source[carrier] = carrier_source(plan, carrier, kFitComposite, seed);
  }
  std::vector<hmp::Iq> stream = model_interp(context, plan, source, kFitComposite);
  if (plan.cfr) {
    hmp::CfrEvent event;
    event.config.enable = true;
    event.config.thresh = traffic.threshold;
    event.table_flip = true;
    event.table = plan_pulse(plan, plan.offset);
    for (int stage = 0; stage < 2; stage++) stream = hmp::run_cfr_stage(context.params, stream, {event}).out;
  }

  // one drive scale for the fit and both measured runs, as for a physical PA
  FixedLut lut;
  lut.drive_rms = rms(stream, 1000);
  hmp::PaModel pa(context.options.pa);
  pa.set_reference_rms(lut.drive_rms);
  lut.fit = hmp::fit_dpd(context.params, pa, stream, context.options.backoff_db, hmp::kUnityGain);
  checks().expect(lut.fit.converged, "dpd_fit", "the fixed LUT fit did not converge: " + lut.fit.failure);

  std::string residuals;
  for (double value : lut.fit.fit_error_db) residuals += format(" %.1f", value);
  checks().note(format("fixed LUT: fitted on the model stage-2 output of its own stimulus, PA %s with 1 dB "
                       "compression %.2f dB above %.1f LSB rms, postinverse residual per iteration%s dB",
                       context.options.pa.c_str(), context.options.backoff_db, lut.drive_rms, residuals.c_str()));
  return lut;
}

std::vector<hmp::Iq> pa_output(const hmp::PaModel& pa, const std::vector<hmp::Iq>& drive, double backoff_db) {
  std::vector<hmp::Iq> out;
  out.reserve(drive.size());
  for (const auto& value : pa.run(drive, backoff_db)) {
    hmp::Iq sample;
    sample.i = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.real() + 0.5))));
    sample.q = static_cast<int32_t>(std::max(-32768.0, std::min(32767.0, std::floor(value.imag() + 0.5))));
    out.push_back(sample);
  }
  return out;
}

// PA output with the fixed LUT against the PA driven by the stage-2 output itself
void measure_pa(Context& context, const FixedLut& lut, const std::string& directory, const std::string& analysis,
                uint64_t first, uint64_t end) {
  double backoff = context.options.backoff_db;
  hmp::PaModel pa(context.options.pa);
  pa.set_reference_rms(lut.drive_rms);
  std::vector<hmp::Iq> stage2 = slice(context.bench.cfr2.samples, first, end);
  std::vector<hmp::Iq> dac = slice(context.bench.dac.samples, first, end);
  std::vector<hmp::Iq> ideal =
      hmp::dpd_dac(hmp::dpd_actuate(context.params, lut.fit.coefficients, stage2), hmp::kUnityGain);
  checks().note(format("PA drive: stage-2 rms of this run %.1f LSB, %.2f dB from the fit stream", rms(stage2),
                       20.0 * std::log10(rms(stage2) / lut.drive_rms)));

  struct Drive {
    const char* label;
    const char* file;
    const std::vector<hmp::Iq>* samples;
    std::map<std::string, double> values;
    bool measured = false;
  };
  Drive drives[] = {
      {"pa", "pa.iq16", &dac, {}, false},
      {"pa without predistortion", "pa_bypass.iq16", &stage2, {}, false},
      {"pa with the double-precision actuator", "pa_double.iq16", &ideal, {}, false},
  };
  for (Drive& drive : drives) {
    std::string path = directory + "/" + drive.file;
    if (!checks().expect(write_iq16(path, pa_output(pa, *drive.samples, backoff)), "dump", "could not write " + path)) {
      continue;
    }
    std::string arguments = "--in " + path + " --ref " + directory + "/interp.iq16" + analysis;
    drive.measured = analyze(drive.label, arguments, drive.values);
  }

  // the fixed LUT must beat no predistortion, and both figures are printed either way
  double with_lut = drives[0].measured ? drives[0].values["aclr_db"] : NAN;
  double without = drives[1].measured ? drives[1].values["aclr_db"] : NAN;
  double ideal_aclr = drives[2].measured ? drives[2].values["aclr_db"] : NAN;
  checks().note(format("ACLR at the PA output: %.2f dBc with the fixed LUT, %.2f dBc without predistortion, "
                       "improvement %.2f dB (%.2f dBc with the double-precision actuator)",
                       with_lut, without, without - with_lut, ideal_aclr));
  checks().expect(drives[0].measured && drives[1].measured && with_lut < without, "pa_aclr",
                  format("ACLR at the PA output with the fixed LUT %.2f dBc is not better than %.2f dBc without "
                         "predistortion",
                         with_lut, without));
}

// CFR target on the stretch after a retune
// The stretch starts one pulse length after the retune's marker leaves stage 2, because a pulse started on the old
// table and the interpolator's old-frequency history reach past the marked sample. The carriers of the ACLR figure
// are read back from the committed NCO words.
void measure_after_retune(Context& context, const Plan& plan, const std::string& directory) {
  const Options& options = context.options;
  Bench& bench = context.bench;
  int carrier = options.retune;
  if (carrier >= plan.carriers) return;

  const PendingCommit* retune = nullptr;
  for (const PendingCommit& pending : bench.commits()) {
    if (pending.resolved && pending.commit.carrier.enable[carrier] &&
        pending.commit.carrier.freq[carrier] != nco_word(plan.offset[carrier])) {
      retune = &pending;
      break;
    }
  }
  if (!checks().expect(retune != nullptr, "cfr_target_retune", "no commit retuned the carrier")) return;

  uint64_t marked = 5 * retune->commit.composite_index;
  const std::vector<uint64_t>& marks = bench.cfr2.marks;
  bool seen = std::find(marks.begin(), marks.end(), marked) != marks.end();
  if (!checks().expect(seen, "cfr_target_retune",
                       format("the retune marker at composite sample %llu never left stage 2",
                              static_cast<unsigned long long>(retune->commit.composite_index)))) {
    return;
  }

  constexpr uint64_t kSettleSamples = 256;
  uint64_t first = (marked + kSettleSamples) & ~1ull;
  uint64_t end = std::min<uint64_t>(5 * bench.commits().back().commit.composite_index, bench.cfr2.samples.size());
  end = std::min<uint64_t>(end, bench.interp.samples.size());
  if (!checks().expect(end > first && end - first >= 100000, "cfr_target_retune",
                       format("only %lld stage-2 samples after the retune, the 0.01%% point needs 100,000",
                              static_cast<long long>(end) - static_cast<long long>(first)))) {
    return;
  }

  std::string carriers;
  for (int index = 0; index < plan.carriers; index++) {
    double turns = retune->commit.carrier.freq[index] / 4294967296.0;
    if (turns >= 0.5) turns -= 1.0;
    carriers += format(" --carrier %.0f:%.0f", turns * 30.72e6, plan.bandwidth[index]);
  }
  bool ok = write_iq16(directory + "/cfr2_after_retune.iq16", slice(bench.cfr2.samples, first, end));
  ok &= write_iq16(directory + "/interp_after_retune.iq16", slice(bench.interp.samples, first, end));
  if (!checks().expect(ok, "dump", "could not write the retune window into " + directory)) return;
  checks().note(format("retune window: stage-2 samples %llu to %llu, marker at %llu",
                       static_cast<unsigned long long>(first), static_cast<unsigned long long>(end),
                       static_cast<unsigned long long>(marked)));

  std::map<std::string, double> values;
  bool measured = analyze("cfr2 after the retune", "--in " + directory + "/cfr2_after_retune.iq16 --ref " + directory +
                                                      "/interp_after_retune.iq16 --rate 153600000" + carriers,
                          values);
  if (!measured) return;
  double papr = values["ccdf_papr_db"];
  double evm = values.count("evm_pct") ? values["evm_pct"] : 1e9;
  checks().expect(std::fabs(papr - options.cfr_papr_db) <= 0.3, "cfr_target_retune",
                  format("0.01%% PAPR at the stage-2 output after the retune %.2f dB, target %.2f dB within 0.3 dB",
                         papr, options.cfr_papr_db));
  checks().expect(evm <= 4.0, "cfr_target_retune",
                  format("EVM at the stage-2 output after the retune %.2f%%, limit 4%%", evm));
}

// sample files of the active part of the run, and the measurements on them
void dump_and_analyze(Context& context, const Plan& plan, const Traffic& traffic, const Expected& expected,
                      const FixedLut* lut) {
  std::string directory = run_directory(context.options);
  uint64_t first = traffic.first_composite;
  uint64_t end = context.bench.commits().back().commit.composite_index;
  std::vector<hmp::Iq> inputs[2];
  for (uint64_t index = first; index < end && index < context.bench.slots.size(); index++) {
    for (int carrier = 0; carrier < 2; carrier++) {
      const hmp::SlotInput& slot = context.bench.slots[index];
      inputs[carrier].push_back(slot.present[carrier] ? slot.sample[carrier] : hmp::Iq{});
    }
  }
  Bench& bench = context.bench;
  bool ok = write_iq16(directory + "/in0.iq16", inputs[0]);
  ok &= write_iq16(directory + "/in1.iq16", inputs[1]);
  ok &= write_iq16(directory + "/composite.iq16", slice(bench.composite.samples, first, end));
  ok &= write_iq16(directory + "/interp.iq16", slice(bench.interp.samples, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/cfr1.iq16", slice(bench.cfr1.samples, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/cfr2.iq16", slice(bench.cfr2.samples, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/act.iq16", slice(bench.act.samples, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/dac.iq16", slice(bench.dac.samples, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/model_composite.iq16", slice(expected.chain.composite, first, end));
  ok &= write_iq16(directory + "/model_interp.iq16", slice(expected.chain.interp, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/model_cfr1.iq16", slice(expected.chain.cfr1, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/model_cfr2.iq16", slice(expected.chain.cfr2, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/model_act.iq16", slice(expected.act.z, 5 * first, 5 * end));
  ok &= write_iq16(directory + "/model_dac.iq16", slice(expected.dac, 5 * first, 5 * end));
  checks().expect(ok, "dump", "could not write the sample files into " + directory);
  checks().note(format("sample files: %s (composite samples %llu to %llu)", directory.c_str(),
                       static_cast<unsigned long long>(first), static_cast<unsigned long long>(end)));

  if (context.options.no_figures) {
    checks().note("filter check, ACLR, EVM and CCDF not computed (--no-figures)");
    return;
  }

  std::string filter_output;
  std::map<std::string, double> filter_values;
  int status = run_script("dv/scripts/check_filters.py", directory, filter_values, filter_output);
  checks().expect(status == 0, "filters", format("check_filters.py exited with %d: %s", status, filter_output.c_str()));

  std::string carriers;
  for (int carrier = 0; carrier < plan.carriers; carrier++) {
    carriers += format(" --carrier %.0f:%.0f", plan.offset[carrier], plan.bandwidth[carrier]);
  }
  std::string rate = " --rate 153600000";
  std::map<std::string, double> cfr_values;
  bool measured = analyze("cfr2", "--in " + directory + "/cfr2.iq16 --ref " + directory + "/interp.iq16" + rate + carriers,
                          cfr_values);
  std::map<std::string, double> dac_values;
  analyze("dac", "--in " + directory + "/dac.iq16 --ref " + directory + "/interp.iq16" + rate + carriers, dac_values);

  if (lut != nullptr) measure_pa(context, *lut, directory, rate + carriers, 5 * first, 5 * end);

  if (context.options.cfr_papr_set && measured) {
    double papr = cfr_values["ccdf_papr_db"];
    double evm = cfr_values.count("evm_pct") ? cfr_values["evm_pct"] : 1e9;
    checks().expect(std::fabs(papr - context.options.cfr_papr_db) <= 0.3, "cfr_target",
                    format("0.01%% PAPR at the stage-2 output %.2f dB, target %.2f dB within 0.3 dB", papr,
                           context.options.cfr_papr_db));
    checks().expect(evm <= 4.0, "cfr_target", format("EVM at the stage-2 output %.2f%%, limit 4%%", evm));
  }
  if (context.options.cfr_papr_set && context.options.retune >= 0) measure_after_retune(context, plan, directory);
}

void traffic_scenario(Context& context, Plan plan, int64_t fallback_length) {
  int64_t length = run_length(context, fallback_length);
  start(context);
  Traffic traffic = make_traffic(context, plan, length);
  bool with_pa = !context.options.pa.empty();
  FixedLut lut;
  if (with_pa) {
    lut = fixed_lut(context, plan, traffic);
    context.firmware.load_lut(lut.fit.bank);
    context.firmware.lut_swap();
    context.firmware.set_dpd_enable(true);
  }
  configure(context, plan, traffic);
  uint64_t first = traffic.first_composite;
  run_to(context, plan, traffic, first + length / 3);
  context.firmware.start_histogram(false, 22, 2048);
  context.firmware.wait_histogram(20000);
  if (!with_pa) {
    context.firmware.load_lut(random_bank(context.params, context.options.seed, 400));
    context.firmware.lut_swap();
    context.firmware.set_dpd_enable(true);
  }
  run_to(context, plan, traffic, first + 2 * length / 3);
  context.firmware.start_histogram(true, 22, 2048);
  context.firmware.wait_histogram(20000);
  run_to(context, plan, traffic, first + length);
  checks().expect(context.options.retune < 0 || traffic.retuned, "options",
                  format("the run ended at composite sample %zu before the retune of --at %lld",
                         context.bench.slots.size(), static_cast<long long>(context.options.at)));
  Expected expected = finish(context);
  dump_and_analyze(context, plan, traffic, expected, with_pa ? &lut : nullptr);
}

void one_carrier(Context& context) { traffic_scenario(context, one_carrier_plan(context), 60000); }

void two_carrier(Context& context) {
  if (!checks().expect(context.params.num_carriers == 2, "options", "two_carrier needs a two-carrier build")) return;
  traffic_scenario(context, two_carrier_plan(context), 60000);
}

// noise traffic with tvalid gaps, random gains and a carrier switched off and on
void gaps(Context& context) {
  Plan plan = two_carrier_plan(context);
  plan.ofdm = false;
  plan.gap_probability = 0.2;
  plan.gap_max = 6;
  plan.papr_db = 7.0;
  std::uniform_int_distribution<int> gain(9000, 20000);
  plan.gain[0] = gain(context.random);
  plan.gain[1] = -gain(context.random);
  int64_t length = run_length(context, 30000);
  Traffic traffic = start_traffic(context, plan, length);
  run_to(context, plan, traffic, traffic.first_composite + length);
  finish(context);
}

void carrier_switch(Context& context) {
  Plan plan = two_carrier_plan(context);
  plan.ofdm = false;
  int64_t length = run_length(context, 30000);
  Traffic traffic = start_traffic(context, plan, length);
  uint64_t first = traffic.first_composite;
  uint32_t on = plan.carriers == 2 ? 3u : 1u;
  run_to(context, plan, traffic, first + length / 4);
  context.firmware.set_carrier_enable(on & ~1u);
  context.firmware.commit();
  context.firmware.wait_commit();
  run_to(context, plan, traffic, first + length / 2);
  context.firmware.set_carrier_enable(on);
  context.firmware.commit();
  context.firmware.wait_commit();
  run_to(context, plan, traffic, first + length);
  finish(context);
}

// gains, output gain, an NCO word, thresholds and a pulse table in one commit, armed in the cycle of a strobe edge
void commit_all(Context& context) {
  Plan plan = two_carrier_plan(context);
  plan.ofdm = false;
  plan.papr_db = 6.5;
  int64_t length = run_length(context, 30000);
  Traffic traffic = start_traffic(context, plan, length);
  uint64_t first = traffic.first_composite;
  Firmware& firmware = context.firmware;
  for (int round = 0; round < 2; round++) {
    run_to(context, plan, traffic, first + (round + 1) * length / 3);
    double offsets[2] = {plan.offset[0] + (round == 0 ? 1.0e6 : 0.0), plan.offset[1]};
    int32_t scale = round == 0 ? 2 : 1;
    for (int carrier = 0; carrier < plan.carriers; carrier++) {
      firmware.set_carrier(carrier, nco_word(offsets[carrier]), plan.gain[carrier] / scale);
    }
    uint32_t threshold = traffic.threshold / static_cast<uint32_t>(scale);
    firmware.set_cfr(3, threshold, threshold);
    firmware.set_gain_out(round == 0 ? 20000 : hmp::kUnityGain);
    load_pulses(context, plan, offsets);
    firmware.commit(true);
    firmware.wait_commit();
  }
  run_to(context, plan, traffic, first + length);
  finish(context);
}

// several banks swapped during traffic, with the predistorter switched on and off
void lut_swap(Context& context) {
  Plan plan = one_carrier_plan(context);
  plan.ofdm = false;
  int64_t length = run_length(context, 30000);
  Traffic traffic = start_traffic(context, plan, length);
  uint64_t first = traffic.first_composite;
  Firmware& firmware = context.firmware;
  for (int round = 0; round < 4; round++) {
    firmware.load_lut(random_bank(context.params, context.options.seed * 17 + round, 300 + 200 * round));
    firmware.lut_swap();
    if (round == 0) firmware.set_dpd_enable(true);
    if (round == 2) firmware.set_dpd_enable(false);
    if (round == 3) firmware.set_dpd_enable(true);
    uint32_t status = firmware.read(HMP_DPD_STATUS);
    checks().expect((status & 0x7u) == (HMP_DPD_STATUS_ACTIVE_VALID | (firmware.dpd_enable ? HMP_DPD_STATUS_ENABLED : 0u)),
                    "status", format("DPD_STATUS 0x%08x after swap %d", status, round));
    run_to(context, plan, traffic, first + (round + 1) * length / 4);
  }
  finish(context);
}

void expect_lut_state(Context& context, const std::string& when) {
  Firmware& firmware = context.firmware;
  uint32_t status = firmware.read(HMP_STATUS);
  uint32_t dpd = firmware.read(HMP_DPD_STATUS);
  bool stale = firmware.lut_stale;
  bool valid = firmware.lut_active_valid;
  checks().expect(((status & HMP_STATUS_LUT_STALE) != 0) == stale && ((status & HMP_STATUS_LUT_ACTIVE_VALID) != 0) == valid,
                  "status", format("%s: STATUS 0x%08x, expected LUT_STALE %d LUT_ACTIVE_VALID %d", when.c_str(), status,
                                   stale, valid));
  checks().expect(((dpd & HMP_DPD_STATUS_STALE) != 0) == stale && ((dpd & HMP_DPD_STATUS_ACTIVE_VALID) != 0) == valid,
                  "status", format("%s: DPD_STATUS 0x%08x, expected STALE %d ACTIVE_VALID %d", when.c_str(), dpd, stale,
                                   valid));
}

// each refusal leaves every readable register as it was, and the bank that finally swaps is exactly the written one
void lut_refusals(Context& context) {
  Plan plan = noise_plan(context);
  start(context);
  Firmware& firmware = context.firmware;
  expect_lut_state(context, "after reset");

  auto before = firmware.snapshot(false);
  firmware.lut_swap();
  firmware.compare_snapshot(before, "LUT_SWAP before any load");
  firmware.set_dpd_enable(true);
  firmware.compare_snapshot(before, "DPD_CTRL.ENABLE before any swap");

  hmp::LutBank bank = random_bank(context.params, context.options.seed, 500);
  hmp::LutBank partial = bank;
  partial.resize(bank.size() / 2);
  firmware.load_lut(partial);
  partial.back().pop_back();
  expect_lut_state(context, "after a partial load");
  before = firmware.snapshot(false);
  firmware.lut_swap();
  firmware.compare_snapshot(before, "LUT_SWAP after a partial load");
  firmware.set_dpd_enable(true);
  firmware.compare_snapshot(before, "DPD_CTRL.ENABLE after a partial load");

  firmware.load_lut(bank);
  expect_lut_state(context, "after a full load");
  before = firmware.snapshot(false);
  firmware.set_dpd_enable(true);
  firmware.compare_snapshot(before, "DPD_CTRL.ENABLE with a fresh shadow but no swap");

  int64_t length = run_length(context, 20000);
  Traffic traffic = make_traffic(context, plan, length);
  configure(context, plan, traffic);
  firmware.lut_swap();
  expect_lut_state(context, "after the first swap");
  firmware.set_dpd_enable(true);
  run_to(context, plan, traffic, traffic.first_composite + length);
  finish(context);
}

struct Refusal {
  bool write;
  uint32_t address;
  uint32_t data;
  uint32_t strobe;
  const char* reason;
};

void refuse(Context& context, const Refusal& refusal, bool with_tables) {
  Firmware& firmware = context.firmware;
  auto before = firmware.snapshot(with_tables);
  if (refusal.write) {
    firmware.write_refused(refusal.address, refusal.data, refusal.reason, refusal.strobe);
  } else {
    firmware.read_refused(refusal.address, refusal.reason);
  }
  firmware.compare_snapshot(before, format("%s 0x%04x (%s)", refusal.write ? "write" : "read", refusal.address,
                                           refusal.reason));
}

// every PSLVERR case of the register map, each followed by a read-back of everything it could have touched
void pslverr(Context& context) {
  start(context);
  Firmware& firmware = context.firmware;
  Plan plan = one_carrier_plan(context);
  double offsets[2] = {0.0, 0.0};
  load_pulses(context, plan, offsets);
  firmware.set_cfr(0, 30000, 30000);
  firmware.commit();
  firmware.wait_commit();
  firmware.write(HMP_GUARD_RAMP_STEP, 0x123);

  int branches = 2 * context.params.mem_depth;
  std::vector<Refusal> cases = {
      {true, 0x034, 1, 0xF, "unmapped"}, {false, 0x034, 0, 0xF, "unmapped"}, {true, 0x03C, 1, 0xF, "unmapped"},
      {false, 0x054, 0, 0xF, "unmapped"}, {true, 0x05C, 1, 0xF, "unmapped"}, {false, 0x074, 0, 0xF, "unmapped"},
      {true, 0x090, 1, 0xF, "unmapped"}, {false, 0x09C, 0, 0xF, "unmapped"}, {true, 0x130, 1, 0xF, "unmapped"},
      {false, 0x17C, 0, 0xF, "unmapped"}, {true, 0x200, 1, 0xF, "unmapped"}, {false, 0x0FFC, 0, 0xF, "unmapped"},
      {true, 0x2800, 1, 0xF, "unmapped"}, {false, 0x2FFC, 0, 0xF, "unmapped"}, {true, 0xF000, 1, 0xF, "unmapped"},
      {false, 0xFFFC, 0, 0xF, "unmapped"},
      {true, 0x001, 1, 0xF, "misaligned"}, {false, 0x046, 0, 0xF, "misaligned"}, {true, 0x046, 0x1234, 0xF, "misaligned"},
      {true, 0x1002, 1, 0xF, "misaligned"}, {true, 0x2003, 1, 0xF, "misaligned"}, {false, 0x2001, 0, 0xF, "misaligned"},
      {true, HMP_CAR0_FREQ, 0x11111111, 0x1, "partial strobe"}, {true, HMP_CAR0_FREQ, 0x11111111, 0x3, "partial strobe"},
      {true, HMP_CAR0_FREQ, 0x11111111, 0x7, "partial strobe"}, {true, HMP_CAR0_FREQ, 0x11111111, 0x0, "no strobe"},
      {true, HMP_IRQ_ENABLE, 0xFF, 0xE, "partial strobe"}, {true, HMP_GUARD_POWER_LIMIT, 5, 0x8, "partial strobe"},
      {true, HMP_CTRL, HMP_CTRL_COMMIT, 0x1, "partial strobe on CTRL.COMMIT"},
      {true, HMP_LUT_ENTRY(0, 0), 0x12345678, 0x3, "partial strobe"},
      {true, HMP_PULSE_TAP(0, 5), 0x12345678, 0xC, "partial strobe"},
      {true, HMP_ID, 0, 0xF, "read-only"}, {true, HMP_PARAMS, 0, 0xF, "read-only"}, {true, HMP_STATUS, 0, 0xF, "read-only"},
      {true, HMP_SAMPLE_COUNT, 0, 0xF, "read-only"}, {true, HMP_COMMIT_TS, 0, 0xF, "read-only"},
      {true, HMP_SWAP_TS, 0, 0xF, "read-only"}, {true, HMP_UNDERFLOW0, 0, 0xF, "read-only"},
      {true, HMP_UNDERFLOW1, 0, 0xF, "read-only"}, {true, HMP_CFR1_CLIP_COUNT, 0, 0xF, "read-only"},
      {true, HMP_CFR2_CLIP_COUNT, 0, 0xF, "read-only"}, {true, HMP_DPD_STATUS, 0, 0xF, "read-only"},
      {true, HMP_DAC_SAT_COUNT, 0, 0xF, "read-only"}, {true, HMP_GUARD_STATUS, 0, 0xF, "read-only"},
      {true, HMP_GUARD_TRIP_COUNT, 0, 0xF, "read-only"}, {true, HMP_HIST_STATUS, 0, 0xF, "read-only"},
      {true, HMP_HIST_TS, 0, 0xF, "read-only"}, {true, HMP_HIST_BIN(0), 0, 0xF, "read-only"},
      {true, HMP_HIST_BIN(31), 0, 0xF, "read-only"},
      {false, HMP_LUT_ENTRY(0, 0), 0, 0xF, "LUT window read"}, {false, HMP_LUT_ENTRY(1, 3), 0, 0xF, "LUT window read"},
      {true, HMP_LUT_ENTRY(branches, 0), 0x4000, 0xF, "LUT branch not built"},
      {true, HMP_LUT_ENTRY(15, 63), 0x4000, 0xF, "LUT branch not built"},
      {true, HMP_PULSE_TAP(0, 255), 1, 0xF, "pulse tap 255"}, {false, HMP_PULSE_TAP(1, 255), 0, 0xF, "pulse tap 255"},
      {true, HMP_DPD_CTRL, HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(0), 0xF, "ADAPT with ITER_COUNT 0"},
      {true, HMP_DPD_CTRL, HMP_DPD_BUILD | HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(1), 0xF, "BUILD and ADAPT"},
      {true, HMP_DPD_CTRL, HMP_DPD_LUT_SWAP | HMP_DPD_BUILD, 0xF, "LUT_SWAP and BUILD"},
      {true, HMP_DPD_CTRL, HMP_DPD_LUT_SWAP | HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(1), 0xF, "LUT_SWAP and ADAPT"},
      {true, HMP_DPD_CTRL, HMP_DPD_LUT_SWAP, 0xF, "LUT_SWAP while stale"},
      {true, HMP_DPD_CTRL, HMP_DPD_ENABLE, 0xF, "ENABLE before any swap"},
      {true, HMP_GUARD_CTRL, HMP_GUARD_MUTE | HMP_GUARD_RELEASE, 0xF, "MUTE and RELEASE"},
      {true, HMP_CAPTURE_TS, 1, 0xF, "read-only"}, {true, HMP_RESTART_COUNT, 1, 0xF, "read-only"},
      {true, HMP_ADAPT_STATUS, 1, 0xF, "read-only"}, {true, HMP_CAPTURE_POWER, 1, 0xF, "read-only"},
      {true, HMP_CAPTURE_PEAK, 1, 0xF, "read-only"}, {true, HMP_CAPTURE_SAT, 1, 0xF, "read-only"},
      {true, HMP_ALIGN_DELAY, 1, 0xF, "read-only"}, {true, HMP_ALIGN_GAIN, 1, 0xF, "read-only"},
      {true, HMP_ALIGN_RANGE, 1, 0xF, "read-only"}, {true, HMP_PRESCALE, 1, 0xF, "read-only"},
      {true, HMP_CYCLES_WAIT, 1, 0xF, "read-only"}, {true, HMP_CYCLES_ITER, 1, 0xF, "read-only"},
      {false, 0x0FC, 0, 0xF, "unmapped"}, {true, 0x0FC, 1, 0xF, "unmapped"},
      {true, HMP_COEF(HMP_VEC_CUR, 0, 0), 1, 0xF, "c_cur is read-only"},
      {true, HMP_COEF(HMP_VEC_LS, 3, 1), 1, 0xF, "c_ls is read-only"},
      {true, HMP_COEF(HMP_VEC_NEW, 2, 0), 1, 0x3, "partial strobe"},
      {false, HMP_COEF(3, 0, 0), 0, 0xF, "coefficient vector 3 not mapped"},
      {true, HMP_REF_CAPTURE(0), 1, 0xF, "reference capture is read-only"},
      {true, HMP_OBS_CAPTURE(5), 1, 0xF, "observation capture is read-only"},
      {true, HMP_GRAM_WORD(0, 0), 1, 0xF, "Gram window is read-only"},
      {true, HMP_GRAM_WORD(2, 100), 1, 0xF, "Gram window is read-only"},
  };
  if (context.params.lut_entries < 64) {
    cases.push_back({true, HMP_LUT_ENTRY(0, context.params.lut_entries), 0x4000, 0xF, "LUT entry not built"});
  }
  if (context.params.mem_depth < 4) {
    int beyond = 8 * context.params.mem_depth;
    cases.push_back({true, HMP_COEF(HMP_VEC_NEW, beyond, 0), 1, 0xF, "coefficient beyond 8 M"});
    cases.push_back({false, HMP_COEF(HMP_VEC_CUR, beyond, 1), 0, 0xF, "coefficient beyond 8 M"});
  }
  for (const auto& refusal : cases) {
    bool tables = refusal.address >= 0x2000 && refusal.address < 0x2800;
    refuse(context, refusal, tables);
  }

  // committed values from arming until the commit is over
  context.bench.set_strobe_enable(false);
  firmware.set_carrier(0, 0x01000000, 0x2000);
  firmware.commit();
  std::vector<Refusal> armed = {
      {true, HMP_CAR_ENABLE, 1, 0xF, "committed, armed"}, {true, HMP_CAR0_FREQ, 5, 0xF, "committed, armed"},
      {true, HMP_CAR1_FREQ, 5, 0xF, "committed, armed"}, {true, HMP_CAR0_GAIN, 5, 0xF, "committed, armed"},
      {true, HMP_CAR1_GAIN, 5, 0xF, "committed, armed"}, {true, HMP_CFR_CTRL, 3, 0xF, "committed, armed"},
      {true, HMP_CFR1_THRESH, 5, 0xF, "committed, armed"}, {true, HMP_CFR2_THRESH, 5, 0xF, "committed, armed"},
      {true, HMP_DPD_GOUT, 5, 0xF, "committed, armed"}, {true, HMP_PULSE_TAP(0, 0), 5, 0xF, "pulse word, armed"},
      {true, HMP_PULSE_TAP(1, 254), 5, 0xF, "pulse word, armed"}, {true, HMP_CTRL, HMP_CTRL_COMMIT, 0xF, "second COMMIT"},
  };
  for (const auto& refusal : armed) refuse(context, refusal, refusal.address >= 0x2000);
  context.bench.set_strobe_enable(true);
  firmware.wait_commit();

  // registers that accept writes read back what was written
  firmware.write(HMP_GUARD_PEAK_COUNT, 0xFFFF);
  checks().expect(firmware.read(HMP_GUARD_PEAK_COUNT) == 0xFFFF, "registers", "GUARD_PEAK_COUNT read-back");
  checks().expect(firmware.read(HMP_CAR0_FREQ) == 0x01000000, "registers", "CAR0_FREQ read-back after the commit");
  checks().expect(firmware.read(HMP_CAR0_GAIN) == 0x2000, "registers", "CAR0_GAIN read-back after the commit");
}

// pulse writes refused while a commit is armed, then a partly written table that must not flip
void pulse_tables(Context& context) {
  Plan plan = one_carrier_plan(context);
  plan.ofdm = false;
  plan.papr_db = 6.0;
  int64_t length = run_length(context, 30000);
  Traffic traffic = start_traffic(context, plan, length);
  uint64_t first = traffic.first_composite;
  Firmware& firmware = context.firmware;
  run_to(context, plan, traffic, first + length / 3);

  context.bench.set_strobe_enable(false);
  firmware.set_cfr(3, traffic.threshold - 500, traffic.threshold);
  firmware.commit();
  auto before = firmware.snapshot(true, true);
  firmware.write_refused(HMP_PULSE_TAP(0, 127), 0x1234, "pulse word while armed");
  firmware.write_refused(HMP_PULSE_TAP(1, 0), 0x1234, "pulse word while armed");
  firmware.write_refused(HMP_CFR1_THRESH, 100, "threshold while armed");
  firmware.compare_snapshot(before, "pulse and threshold writes while armed");
  context.bench.set_strobe_enable(true);
  firmware.wait_commit();
  run_to(context, plan, traffic, first + length / 2);

  // stage 1 gets a partial table, stage 2 a whole one
  double offsets[2] = {1.5e6, 0.0};
  std::vector<double> offset_list = {offsets[0]};
  std::vector<double> width_list = {14e6};
  hmp::PulseTable pulse = make_pulse(offset_list, width_list);
  firmware.load_pulse(0, pulse, 100);
  firmware.load_pulse(1, pulse);
  firmware.commit();
  firmware.wait_commit();
  run_to(context, plan, traffic, first + 3 * length / 4);

  // the flipped stage's shadow holds the table it replaced
  if (firmware.pulse_shadow_known[1]) {
    hmp::PulseTable previous = make_pulse({0.0}, {plan.bandwidth[0]});
    uint64_t wrong = 0;
    for (int tap = 0; tap < hmp::kPulseTaps; tap++) {
      uint32_t word = firmware.read(HMP_PULSE_TAP(1, tap));
      wrong += word != HMP_IQ(previous[tap].i, previous[tap].q);
    }
    checks().expect(wrong == 0, "pulse_shadow",
                    format("%llu words of the stage 2 shadow differ from the table it replaced",
                           static_cast<unsigned long long>(wrong)));
  }

  // the next commit clears TABLE_ERR and flips nothing
  firmware.commit();
  firmware.wait_commit();
  run_to(context, plan, traffic, first + length);
  finish(context);
}

// more coincident peaks than generators
void cfr_overflow(Context& context) {
  Plan plan = two_carrier_plan(context);
  plan.ofdm = false;
  plan.papr_db = 3.0;
  int64_t length = run_length(context, 20000);
  Traffic traffic = start_traffic(context, plan, length);
  run_to(context, plan, traffic, traffic.first_composite + length);
  Expected expected = finish(context);
  checks().expect(expected.chain.clips[0] > 0, "scenario",
                  "the model hard-clipped no peak, so the overflow case was not exercised");
}

// reset in the middle of traffic, then an access and an offered sample in cycle 0
void reset_traffic(Context& context) {
  Plan plan = two_carrier_plan(context);
  plan.ofdm = false;
  int64_t length = run_length(context, 15000);
  Traffic traffic = start_traffic(context, plan, length);
  context.firmware.load_lut(random_bank(context.params, 3, 300));
  context.firmware.lut_swap();
  context.firmware.set_dpd_enable(true);
  run_to(context, plan, traffic, traffic.first_composite + length / 2);

  for (int carrier = 0; carrier < 2; carrier++) context.bench.carrier[carrier].set_gaps(0.0, 0);
  context.bench.reset(5);
  Firmware firmware(context.bench);
  ApbResult first = firmware.access(false, HMP_ID);
  checks().expect(first.setup_cycle == 0 && first.complete_cycle == 2 && first.rdata == 0x484D5031u && !first.slverr,
                  "reset", format("APB read of ID set up in cycle %lld completed in cycle %lld with 0x%08x",
                                  static_cast<long long>(first.setup_cycle), static_cast<long long>(first.complete_cycle),
                                  first.rdata));

  struct ResetValue {
    uint32_t address;
    uint32_t value;
  };
  const ResetValue values[] = {
      {HMP_CTRL, 0}, {HMP_STATUS, 0x4}, {HMP_IRQ_STATUS, 0}, {HMP_IRQ_ENABLE, 0}, {HMP_COMMIT_TS, 0},
      {HMP_SWAP_TS, 0}, {HMP_UNDERFLOW0, 0}, {HMP_UNDERFLOW1, 0}, {HMP_CAR_ENABLE, 0}, {HMP_CAR0_FREQ, 0},
      {HMP_CAR1_FREQ, 0}, {HMP_CAR0_GAIN, 0x4000}, {HMP_CAR1_GAIN, 0x4000}, {HMP_CFR_CTRL, 0},
      {HMP_CFR1_THRESH, 0xFFFF}, {HMP_CFR2_THRESH, 0xFFFF}, {HMP_CFR1_CLIP_COUNT, 0}, {HMP_CFR2_CLIP_COUNT, 0},
      {HMP_DPD_CTRL, 0}, {HMP_DPD_GOUT, 0x4000}, {HMP_DPD_STATUS, 0x1}, {HMP_DAC_SAT_COUNT, 0},
      {HMP_GUARD_CTRL, 0}, {HMP_GUARD_POWER_LIMIT, 0x7FFFFFFF}, {HMP_GUARD_PEAK_LIMIT, 0x7FFFFFFF},
      {HMP_GUARD_PEAK_COUNT, 0}, {HMP_GUARD_RAMP_STEP, 0x100}, {HMP_GUARD_STATUS, 0x8}, {HMP_GUARD_TRIP_COUNT, 0},
      {HMP_HIST_CTRL, 0}, {HMP_HIST_LEN, 0}, {HMP_HIST_STATUS, 0}, {HMP_HIST_TS, 0}};
  for (const auto& entry : values) {
    uint32_t value = firmware.read(entry.address);
    checks().expect(value == entry.value, "reset",
                    format("0x%04x reads 0x%08x after reset, expected 0x%08x", entry.address, value, entry.value));
  }
  for (uint32_t bin = 0; bin < 32; bin++) {
    uint32_t value = firmware.read(HMP_HIST_BIN(bin));
    checks().expect(value == 0, "reset", format("HIST_BIN%u reads 0x%08x after reset", bin, value));
  }
  checks().expect(firmware.check_identity(context.options.params_text), "reset", "ID or PARAMS after reset");

  // traffic again, against a model that starts at this reset
  Scoreboard scoreboard(context.bench, firmware, context.options.text());
  Context again{context.options, context.params, context.bench, firmware, scoreboard, context.random};
  Traffic second = restart_traffic(again, plan, length);
  run_to(again, plan, second, second.first_composite + length / 2);
  finish(again);
}

// the guard opened and released, then the rest of the run with the guard counters checked
void release_and_finish(Context& context, const Plan& plan, Traffic& traffic, const hmp::GuardLimits& open,
                        uint64_t end) {
  context.firmware.set_guard_limits(open, 0x400);
  context.firmware.guard_action(GuardAction::kRelease);
  run_to(context, plan, traffic, end);
  finish(context, true);
}

// trips, ramps, mute timing, release and the histogram of the DAC source
void guard(Context& context) {
  Plan plan = noise_plan(context);
  int64_t length = run_length(context, 30000);
  Traffic traffic = start_traffic(context, plan, length);
  uint64_t first = traffic.first_composite;
  Firmware& firmware = context.firmware;
  run_to(context, plan, traffic, first + 2000);

  double power = traffic.interp_rms * traffic.interp_rms;
  hmp::GuardLimits limits;
  limits.window_log2 = 8;
  limits.power_limit = static_cast<uint32_t>(power / 2);
  firmware.set_guard_limits(limits, 0x400);
  firmware.guard_action(GuardAction::kEnable);
  context.bench.run(1500);
  uint32_t status = firmware.read(HMP_GUARD_STATUS);
  checks().expect((status & 0x7Fu) == (HMP_GUARD_STATUS_TRIPPED | HMP_GUARD_STATUS_MUTED | HMP_GUARD_CAUSE_POWER),
                  "guard_status", format("GUARD_STATUS 0x%08x after a power trip", status));
  checks().expect(context.bench.pa_mute_now(), "pa_mute", "pa_mute low after a power trip");

  hmp::GuardLimits open;
  open.window_log2 = 8;
  firmware.set_guard_limits(open, 0x400);
  firmware.guard_action(GuardAction::kRelease);
  context.bench.run(1000);
  status = firmware.read(HMP_GUARD_STATUS);
  checks().expect((status & 0x7Fu) == HMP_GUARD_STATUS_UNITY, "guard_status",
                  format("GUARD_STATUS 0x%08x after RELEASE and ramp up", status));

  firmware.start_histogram(true, 22, 1024);
  firmware.guard_action(GuardAction::kMute);
  firmware.wait_histogram(20000);
  context.bench.run(1000);
  status = firmware.read(HMP_GUARD_STATUS);
  checks().expect((status & 0x7Fu) == (HMP_GUARD_STATUS_TRIPPED | HMP_GUARD_STATUS_MUTED | HMP_GUARD_CAUSE_FIRMWARE),
                  "guard_status", format("GUARD_STATUS 0x%08x after a firmware mute", status));
  checks().expect(firmware.read(HMP_GUARD_TRIP_COUNT) == 1, "guard_status", "GUARD_TRIP_COUNT is not 1 after a mute");

  hmp::GuardLimits peaks;
  peaks.window_log2 = 10;
  peaks.peak_limit = static_cast<uint32_t>(power * 6);
  peaks.peak_count = 2;
  firmware.set_guard_limits(peaks, 0x400);
  firmware.guard_action(GuardAction::kRelease);
  context.bench.run(3000);
  status = firmware.read(HMP_GUARD_STATUS);
  checks().expect((status & HMP_GUARD_CAUSE_PEAK) != 0, "guard_status",
                  format("GUARD_STATUS 0x%08x, expected a peak trip", status));

  release_and_finish(context, plan, traffic, open, first + length);
}

// SAMPLE_COUNT against the pair on the predistorter output in the cycle each read completes
void sample_count(Context& context) {
  Plan plan = noise_plan(context);
  int64_t length = run_length(context, 10000);
  Traffic traffic = start_traffic(context, plan, length);
  std::uniform_int_distribution<int> pause(0, 40);
  for (int read = 0; read < 50; read++) {
    context.bench.run(pause(context.random));
    context.firmware.read(HMP_SAMPLE_COUNT);
  }
  run_to(context, plan, traffic, traffic.first_composite + length);
  finish(context);
}

// saturation in the predistorter, counter clearing, interrupt masking and clearing, and a histogram restart
void counters(Context& context) {
  Plan plan = noise_plan(context);
  plan.rms_dbfs = -10.0;
  plan.gap_probability = 0.05;
  plan.gap_max = 3;
  int64_t length = run_length(context, 20000);
  start(context);
  Firmware& firmware = context.firmware;
  Traffic traffic = make_traffic(context, plan, length);
  hmp::LutBank bank = random_bank(context.params, context.options.seed, 200);
  for (auto& entry : bank[0]) entry.i = 7500;
  firmware.load_lut(bank);
  firmware.lut_swap();
  firmware.set_dpd_enable(true);
  firmware.set_gain_out(24000);
  configure(context, plan, traffic);
  uint64_t first = traffic.first_composite;
  run_to(context, plan, traffic, first + length / 2);

  firmware.start_histogram(false, 20, 30000);
  context.bench.run(500);
  firmware.start_histogram(false, 20, 1500);
  uint32_t status = firmware.read(HMP_HIST_STATUS);
  checks().expect((status & HMP_HIST_BUSY) != 0, "histogram", format("HIST_STATUS 0x%08x right after a restart", status));
  firmware.wait_histogram(20000);
  run_to(context, plan, traffic, first + length);
  Expected expected = finish(context);
  checks().expect(expected.act.saturated > 0, "scenario", "the model saturated no sample, so DAC_SAT was not exercised");

  // interrupt line follows the enables, and W1C clears only the written bits
  uint32_t irq = firmware.read(HMP_IRQ_STATUS);
  checks().expect((irq & (HMP_IRQ_DAC_SAT | HMP_IRQ_UNDERFLOW)) == (HMP_IRQ_DAC_SAT | HMP_IRQ_UNDERFLOW), "irq",
                  format("IRQ_STATUS 0x%08x, expected DAC_SAT and UNDERFLOW", irq));
  firmware.write(HMP_IRQ_ENABLE, 0);
  firmware.irq_enable = 0;
  context.bench.run(2);
  checks().expect(!context.bench.irq_now(), "irq", "irq high with IRQ_ENABLE zero");
  firmware.write(HMP_IRQ_ENABLE, HMP_IRQ_DAC_SAT);
  context.bench.run(2);
  checks().expect(context.bench.irq_now(), "irq", "irq low with DAC_SAT pending and enabled");
  firmware.write(HMP_IRQ_STATUS, HMP_IRQ_DAC_SAT);
  context.bench.run(2);
  checks().expect(!context.bench.irq_now(), "irq", "irq high after DAC_SAT was cleared");
  uint32_t after = firmware.read(HMP_IRQ_STATUS);
  checks().expect(after == (irq & ~HMP_IRQ_DAC_SAT), "irq",
                  format("IRQ_STATUS 0x%08x after clearing DAC_SAT from 0x%08x", after, irq));

  // counters clear together
  firmware.write(HMP_CTRL, HMP_CTRL_CLEAR_COUNTERS);
  const uint32_t cleared[] = {HMP_UNDERFLOW0, HMP_UNDERFLOW1, HMP_CFR1_CLIP_COUNT, HMP_CFR2_CLIP_COUNT,
                              HMP_DAC_SAT_COUNT, HMP_GUARD_TRIP_COUNT};
  for (uint32_t address : cleared) {
    uint32_t value = firmware.read(address);
    checks().expect(value == 0, "counters", format("0x%04x reads %u after CLEAR_COUNTERS", address, value));
  }
  checks().expect(firmware.read(HMP_CTRL) == 0, "registers", "CTRL does not read zero after CLEAR_COUNTERS");
}

// refused writes into the write-only LUT window leave the shadow bank as written, which only traffic can show
void lut_window_refusals(Context& context) {
  Plan plan = noise_plan(context);
  start(context);
  Firmware& firmware = context.firmware;
  hmp::LutBank bank = random_bank(context.params, context.options.seed, 600);
  firmware.load_lut(bank);
  int branches = 2 * context.params.mem_depth;
  int last = context.params.lut_entries - 1;
  std::vector<Refusal> cases = {
      {true, HMP_LUT_ENTRY(0, 0), 0x7FFF7FFF, 0x3, "partial strobe"},
      {true, HMP_LUT_ENTRY(0, 0), 0x7FFF7FFF, 0xC, "partial strobe"},
      {true, HMP_LUT_ENTRY(1, 5) + 2, 0x7FFF7FFF, 0xF, "misaligned"},
      {true, HMP_LUT_ENTRY(branches - 1, last) + 1, 0x7FFF7FFF, 0xF, "misaligned"},
      {false, HMP_LUT_ENTRY(branches - 1, last), 0, 0xF, "LUT window read"},
      {true, HMP_LUT_ENTRY(branches, 0), 0x7FFF7FFF, 0xF, "LUT branch not built"},
  };
  for (const auto& refusal : cases) refuse(context, refusal, false);
  expect_lut_state(context, "after refused LUT writes on a full shadow");

  int64_t length = run_length(context, 12000);
  Traffic traffic = make_traffic(context, plan, length);
  configure(context, plan, traffic);
  firmware.lut_swap();
  firmware.set_dpd_enable(true);
  run_to(context, plan, traffic, traffic.first_composite + length);
  finish(context);
}

// a RELEASE into a standing peak condition trips again in the pair in which it takes effect
void guard_retrip(Context& context) {
  Plan plan = noise_plan(context);
  int64_t length = run_length(context, 12000);
  Traffic traffic = start_traffic(context, plan, length);
  uint64_t first = traffic.first_composite;
  Firmware& firmware = context.firmware;
  run_to(context, plan, traffic, first + 1000);

  hmp::GuardLimits open;
  open.window_log2 = 10;
  firmware.set_guard_limits(open, 0x400);
  firmware.guard_action(GuardAction::kEnable);
  context.bench.run(200);
  firmware.guard_action(GuardAction::kMute);
  context.bench.run(500);

  hmp::GuardLimits any_peak;
  any_peak.window_log2 = 10;
  any_peak.peak_limit = 0;
  any_peak.peak_count = 0;
  firmware.set_guard_limits(any_peak, 0x400);
  firmware.guard_action(GuardAction::kRelease);
  context.bench.run(1000);
  uint32_t status = firmware.read(HMP_GUARD_STATUS);
  checks().expect((status & 0x7Fu) == (HMP_GUARD_STATUS_TRIPPED | HMP_GUARD_STATUS_MUTED | HMP_GUARD_CAUSE_PEAK),
                  "guard_status", format("GUARD_STATUS 0x%08x after a release into a peak condition", status));

  release_and_finish(context, plan, traffic, open, first + length);
}

// histograms started across the gap in the stream that follows a reset in gapped traffic, each HIST_TS
// checked against the stamp rule on the source's own beats
void check_stamps(Context& context) {
  for (const auto& request : context.firmware.histograms) {
    if (!request.done) continue;
    const TapStream& tap = request.dac_source ? context.bench.dac : context.bench.cfr2;
    uint64_t stamp = hmp::histogram_stamp(tap.beat_cycle, request.complete_cycle);
    checks().expect(request.ts == static_cast<uint32_t>(stamp), "histogram",
                    format("%s histogram started in cycle %lld: HIST_TS %u, expected %llu",
                           request.dac_source ? "DAC" : "CFR", static_cast<long long>(request.complete_cycle),
                           request.ts, static_cast<unsigned long long>(stamp)));
  }
}

void hist_gap(Context& context) {
  Plan plan = two_carrier_plan(context);
  plan.ofdm = false;
  plan.gap_probability = 0.2;
  plan.gap_max = 6;
  plan.papr_db = 7.0;
  int64_t length = run_length(context, 12000);
  Traffic traffic = start_traffic(context, plan, length);
  run_to(context, plan, traffic, traffic.first_composite + length / 2);

  // two resets: the first histogram starts before the stage-2 output is valid, the second after it
  // and before the predistorter output is
  for (int round = 0; round < 2; round++) {
    context.bench.reset(5);
    Firmware firmware(context.bench);
    Scoreboard scoreboard(context.bench, firmware, context.options.text());
    Context again{context.options, context.params, context.bench, firmware, scoreboard, context.random};
    // The second start must complete between the first stage-2 pair and the first predistorter pair,
    // so the source and length are written before the stream arrives.
    if (round == 1) {
      firmware.program_histogram(false, 20, 256);
      // the taps keep the old records until cycle 0 has run
      do {
        context.bench.step();
      } while (context.bench.cfr2.beats() < 2);
    }
    firmware.start_histogram(false, 20, 256, round == 1);
    const HistRequest& request = firmware.histograms.back();
    uint64_t cfr_beats = context.bench.cfr2.beats_before(request.complete_cycle + 1);
    uint64_t act_beats = context.bench.act.beats_before(request.complete_cycle + 1);
    checks().expect(round == 0 ? cfr_beats == 0 : cfr_beats > 0 && act_beats == 0, "scenario",
                    format("HIST_START in cycle %lld with %llu stage-2 and %llu predistorter pairs before it",
                           static_cast<long long>(request.complete_cycle), static_cast<unsigned long long>(cfr_beats),
                           static_cast<unsigned long long>(act_beats)));
    firmware.wait_histogram(20000);
    Traffic second = restart_traffic(again, plan, length);
    firmware.start_histogram(true, 20, 512);
    firmware.wait_histogram(20000);
    run_to(again, plan, second, second.first_composite + length / 4);
    check_stamps(again);
    finish(again);
  }
}

// LUT_SWAP placed so that the new bank starts on the pair that carries a commit marker; the first swap
// measures the cycles from the call to the first new pair on the predistorter output
void swap_at_commit(Context& context) {
  Plan plan = one_carrier_plan(context);
  plan.ofdm = false;
  int64_t length = run_length(context, 40000);
  Traffic traffic = start_traffic(context, plan, length);
  uint64_t first = traffic.first_composite;
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;

  run_to(context, plan, traffic, first + length / 5);
  firmware.load_lut(random_bank(context.params, context.options.seed * 31, 500));
  int64_t called = bench.cycle();
  firmware.lut_swap();
  const ActChange calibration = firmware.act_changes.back();
  firmware.set_dpd_enable(true);
  if (!checks().expect(calibration.swap_ts_read, "scenario", "no SWAP_TS from the first swap")) {
    finish(context);
    return;
  }
  int64_t lead = bench.act.beat_cycle[calibration.swap_ts / 2] - called;

  bool placed = false;
  for (int round = 0; round < 4 && !placed; round++) {
    run_to(context, plan, traffic, first + (round + 2) * length / 7);
    firmware.load_lut(random_bank(context.params, context.options.seed * 31 + round + 1, 300 + 100 * round));
    firmware.set_gain_out(round % 2 == 0 ? 24000 : hmp::kUnityGain);
    size_t marks = bench.interp.marks.size();
    firmware.commit(true);
    while (bench.interp.marks.size() == marks) bench.step();

    // the marked pair reaches the predistorter output after the fixed latency of the two CFR stages
    uint64_t mark = bench.interp.marks.back();
    uint64_t recent = bench.act.beats() - 1;
    int64_t stages = bench.act.beat_cycle[recent] - bench.interp.beat_cycle[recent];
    int64_t target = bench.interp.beat_cycle[mark / 2] + stages - lead;
    if (!checks().expect(target > bench.cycle(), "scenario",
                         format("round %d: the swap would have to start in cycle %lld, before cycle %lld", round,
                                static_cast<long long>(target), static_cast<long long>(bench.cycle())))) {
      break;
    }
    bench.run_until_cycle(target);
    firmware.lut_swap();
    firmware.wait_commit();
    const ActChange& change = firmware.act_changes.back();
    placed = change.swap_ts_read && change.swap_ts == mark;
    checks().note(format("round %d: marker on sample %llu, SWAP_TS %u", round, static_cast<unsigned long long>(mark),
                         change.swap_ts));
    if (!placed && change.swap_ts_read) lead += (static_cast<int64_t>(change.swap_ts) - static_cast<int64_t>(mark)) / 2;
  }
  checks().expect(placed, "scenario", "no swap started on the pair of a commit marker");
  run_to(context, plan, traffic, first + length);
  finish(context);
}

}  // namespace

const std::map<std::string, Scenario>& scenarios() {
  static const std::map<std::string, Scenario> table = {
      {"one_carrier", one_carrier}, {"two_carrier", two_carrier}, {"gaps", gaps},
      {"carrier_switch", carrier_switch}, {"commit_all", commit_all}, {"lut_swap", lut_swap},
      {"lut_refusals", lut_refusals}, {"pslverr", pslverr}, {"pulse_tables", pulse_tables},
      {"cfr_overflow", cfr_overflow}, {"reset_traffic", reset_traffic}, {"guard", guard},
      {"sample_count", sample_count}, {"counters", counters},
      {"guard_retrip", guard_retrip}, {"lut_window_refusals", lut_window_refusals},
      {"hist_gap", hist_gap}, {"swap_at_commit", swap_at_commit},
  };
  return table;
}

}  // namespace sim
