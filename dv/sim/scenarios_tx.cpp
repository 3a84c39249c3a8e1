#include <algorithm>
#include <cmath>
#include <sys/stat.h>

#include "check.h"
#include "hmp_regs.h"
#include "scenarios.h"
#include "signals.h"

namespace sim {
namespace {

// composite samples of one tone record, a power of two so that a tone of whole cycles falls in one FFT bin
constexpr uint64_t kToneRecord = 65536;

// composite samples after a commit mark before the record starts: the channel filter fills in 63
constexpr uint64_t kToneSettle = 256;

// spur level of the NCO table on a full-scale tone, from the specification's carrier path
constexpr double kSpurLimitDbc = -66.0;

// NCO word for k cycles over the record: 2^32 / kToneRecord per cycle keeps the phase on whole steps of 2^16,
// so the record is coherent and, with k odd, ph[31:20] visits all 4,096 angles with four bits truncated below
uint32_t tone_word(int cycles) { return static_cast<uint32_t>(static_cast<int64_t>(cycles) * (int64_t{1} << 16)); }

void begin(Context& context) {
  context.bench.reset(8);
  context.firmware.check_identity(context.options.params_text);
  context.firmware.write(HMP_IRQ_ENABLE, 0xFF);
  context.firmware.irq_enable = 0xFF;
}

// carriers off at a commit, the chain drains, then the counters and every scoreboard
Expected drain_and_check(Context& context, bool guard_counts) {
  FinalCounts counts = drain_counts(context, guard_counts);
  Expected expected = context.scoreboard.check(counts);
  if (!context.options.dump.empty()) context.scoreboard.dump(context.options.dump, expected);
  return expected;
}

// the guard gain that maps both samples of a pair of z onto the DAC pair, -1 if none does; of several, the one
// nearest to `near`
int32_t seen_gain(const Bench& bench, uint64_t pair, int32_t near) {
  int32_t best = -1;
  for (int32_t gain = 0; gain <= hmp::kUnityGain; gain++) {
    bool fits = true;
    for (uint64_t n = 2 * pair; n < 2 * pair + 2 && fits; n++) {
      if (n >= bench.act.samples.size() || n >= bench.dac.samples.size()) return -1;
      const hmp::Iq& z = bench.act.samples[n];
      const hmp::Iq& dac = bench.dac.samples[n];
      fits = dac.i == hmp::saturate(hmp::round_shift(int64_t{z.i} * gain, 14)) &&
             dac.q == hmp::saturate(hmp::round_shift(int64_t{z.q} * gain, 14));
    }
    if (fits && (best < 0 || std::abs(gain - near) < std::abs(best - near))) best = gain;
  }
  return best;
}

// a constant carrier input mixed to tones whose phase steps visit every NCO table entry, one at a positive and
// one at a negative frequency, each record measured on the composite with an FFT
void nco_spur(Context& context) {
  begin(context);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;

  // the filter passes DC at unity, so the composite tone is this amplitude
  const int32_t amplitude = 32000;
  const int tones[] = {4001, -10923};
  std::vector<hmp::Iq> constant(2 * (kToneRecord + kToneSettle) + 60000, hmp::Iq{amplitude, 0});
  bench.carrier[0].set_source(constant);
  bench.carrier[0].set_gaps(0.0, 0);

  std::vector<uint64_t> starts;
  for (size_t index = 0; index < 2; index++) {
    firmware.set_carrier(0, tone_word(tones[index]), hmp::kUnityGain);
    if (index == 0) firmware.set_carrier_enable(1);
    firmware.commit();
    firmware.wait_commit();
    uint64_t mark = bench.commits().back().commit.composite_index;
    uint64_t start = mark + kToneSettle;
    starts.push_back(start);
    while (bench.slots.size() < start + kToneRecord + 8) bench.run(100);
  }
  Expected expected = drain_and_check(context, false);

  std::string directory = run_directory(context.options);
  for (size_t index = 0; index < 2; index++) {
    uint64_t first = starts[index];
    std::vector<hmp::Iq> record;
    std::vector<hmp::Iq> model;
    for (uint64_t c = first; c < first + kToneRecord; c++) {
      if (c < bench.composite.samples.size()) record.push_back(bench.composite.samples[c]);
      if (c < expected.chain.composite.size()) model.push_back(expected.chain.composite[c]);
    }
    if (!checks().expect(record.size() == kToneRecord, "nco_spur",
                         format("tone %d: only %zu composite samples from %llu", tones[index], record.size(),
                                static_cast<unsigned long long>(first)))) {
      continue;
    }

    for (const auto& [name, samples] : {std::make_pair("composite", &record), std::make_pair("model", &model)}) {
      std::string path = directory + format("/tone%zu_%s.iq16", index, name);
      if (!checks().expect(write_iq16(path, *samples), "dump", "could not write " + path)) continue;
      std::map<std::string, double> values;
      std::string output;
      int status = run_script("dv/scripts/analyze.py",
                              format("--in %s --rate 30720000 --tone %d --no-aclr --no-papr", path.c_str(),
                                     tones[index]),
                              values, output);
      if (!checks().expect(status == 0 && values.count("spur_dbc"), "nco_spur",
                           format("analyze.py on the %s tone %d exited with %d: %s", name, tones[index], status,
                                  output.c_str()))) {
        continue;
      }
      double spur = values["spur_dbc"];
      double frequency = tones[index] * 30.72e6 / static_cast<double>(kToneRecord);
      checks().note(format("NCO tone %.4f MHz (word 0x%08x) on the %s: %.2f dBFS, largest spur %.2f dBc in bin %.0f",
                           frequency / 1e6, tone_word(tones[index]), name, values["tone_dbfs"], spur,
                           values["spur_bin"]));
      checks().expect(spur <= kSpurLimitDbc, "nco_spur",
                      format("%s tone %d: largest spur %.2f dBc, the specification's limit is %.1f dBc", name,
                             tones[index], spur, kSpurLimitDbc));
    }
  }
}

// cycles from the entry of a trip pair to the first cycle with TRIPPED set
constexpr int64_t kTripDecision = 7;

// GUARD_CTRL write whose access completes in `cycle`, given the wait states of the write before it
ApbResult guard_write_at(Context& context, int64_t cycle, uint32_t value, int waits) {
  Bench& bench = context.bench;
  while (bench.cycle() < cycle - 2 - waits) bench.step();
  return bench.apb(true, HMP_GUARD_CTRL, value);
}

void record_guard(Firmware& firmware, GuardAction::Kind kind, const hmp::GuardLimits& limits, uint32_t step,
                  const ApbResult& result) {
  GuardAction action;
  action.kind = kind;
  action.limits = limits;
  action.ramp_step = step;
  action.setup_cycle = result.setup_cycle;
  action.complete_cycle = result.complete_cycle;
  firmware.guard_actions.push_back(action);
}

// A measured peak trip placed on a known pair, then RELEASE during its ramp to mute. ENABLE with a peak limit of
// zero and a count of trip_samples - 1 trips in the pair of the window's last counted sample. RELEASE completes
// one cycle before TRIPPED is set (no effect, the trip runs on to a mute), in the first cycle with TRIPPED set,
// in the middle of the ramp, on the pair that would reach zero gain and two pairs after it, where zero gain is
// reached but reaches dac_data only after TRIPPED cleared. The gain must turn round at the RELEASE pair and
// pa_mute must stay low.
void guard_release_in_ramp(Context& context) {
  begin(context);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;

  const uint64_t length = context.options.samples > 0 ? static_cast<uint64_t>(context.options.samples) : 14000;
  std::vector<hmp::Iq> source = noise_carrier(length + 4096, -13.0, context.options.seed * 1000 + 3);
  bench.carrier[0].set_source(source);
  firmware.set_carrier(0, 0, hmp::kUnityGain);
  firmware.set_carrier_enable(1);
  firmware.commit();
  firmware.wait_commit();
  uint64_t first = bench.commits().back().commit.composite_index;
  while (bench.slots.size() < first + 1000) bench.run(50);

  const uint32_t step = 0x100;
  const int64_t ramp_pairs = (hmp::kUnityGain + step - 1) / step;
  const int64_t trip_samples = 40;
  hmp::GuardLimits open;
  open.window_log2 = 10;
  hmp::GuardLimits tripping = open;
  tripping.peak_limit = 0;
  tripping.peak_count = static_cast<uint32_t>(trip_samples - 1);
  const uint32_t enable = HMP_GUARD_ENABLE | HMP_GUARD_WINDOW_LOG2(open.window_log2);

  // GUARD_STATUS read back to back around the trip: TRIPPED must show from the cycle after the trip pair entered
  {
    firmware.set_guard_limits(tripping, step);
    bench.run(20);
    ApbResult on = bench.apb(true, HMP_GUARD_CTRL, enable);
    record_guard(firmware, GuardAction::kEnable, tripping, step, on);
    int64_t trip_entry = on.complete_cycle + trip_samples / 2;
    std::string reads;
    bool ok = true;
    for (int read = 0; read < 16; read++) {
      ApbResult status = bench.apb(false, HMP_GUARD_STATUS, 0);
      int64_t sampled = status.setup_cycle + 1;
      bool tripped = (status.rdata & HMP_GUARD_STATUS_TRIPPED) != 0;
      reads += format(" %+lld:%d", static_cast<long long>(sampled - trip_entry), tripped);
      ok &= tripped == (sampled >= trip_entry + kTripDecision);
    }
    checks().expect(ok, "guard_status",
                    format("GUARD_STATUS.TRIPPED by cycle from the entry of the trip pair (sampled in the first access "
                           "cycle), expected set from %+lld on:",
                           static_cast<long long>(kTripDecision)) +
                        reads);
    ApbResult release = bench.apb(true, HMP_GUARD_CTRL, enable | HMP_GUARD_RELEASE);
    record_guard(firmware, GuardAction::kRelease, open, step, release);
    ApbResult limit = bench.apb(true, HMP_GUARD_PEAK_LIMIT, open.peak_limit);
    checks().expect(!limit.slverr, "apb", "GUARD_PEAK_LIMIT write got PSLVERR");
    bench.run(4 * ramp_pairs + 50);
    ApbResult off = bench.apb(true, HMP_GUARD_CTRL, 0);
    record_guard(firmware, GuardAction::kDisable, open, step, off);
  }

  // the earliest RELEASE that takes completes in the first cycle with TRIPPED set, one cycle earlier has no effect
  struct Case {
    const char* name;
    int64_t pairs;  // from the trip pair to the RELEASE pair
    bool takes;
  };
  const Case cases[] = {
      {"RELEASE one cycle before TRIPPED is set", kTripDecision, false},
      {"RELEASE in the first cycle with TRIPPED set", kTripDecision + 1, true},
      {"RELEASE in the middle of the ramp", 1 + ramp_pairs / 2, true},
      {"RELEASE on the pair that would reach zero gain", ramp_pairs, true},
      {"RELEASE two pairs after zero gain", ramp_pairs + 2, true},
  };
  struct Placed {
    const char* name;
    int64_t enable_cycle;
    int64_t release_cycle;
  };
  std::vector<Placed> placed;
  for (const Case& item : cases) {
    firmware.set_guard_limits(tripping, step);
    bench.run(20);
    size_t mutes_before = bench.mute_rise_cycle.size();
    ApbResult on = bench.apb(true, HMP_GUARD_CTRL, enable);
    record_guard(firmware, GuardAction::kEnable, tripping, step, on);

    // the window starts with the pair entering in the cycle after the write, and RELEASE moves the pair after it
    int64_t trip_entry = on.complete_cycle + trip_samples / 2;
    int64_t release_cycle = trip_entry + item.pairs - 1;
    ApbResult release = guard_write_at(context, release_cycle, enable | HMP_GUARD_RELEASE, on.waits);
    if (item.takes) record_guard(firmware, GuardAction::kRelease, open, step, release);
    ApbResult limit = bench.apb(true, HMP_GUARD_PEAK_LIMIT, open.peak_limit);
    checks().expect(!on.slverr && !release.slverr && !limit.slverr, "apb",
                    format("%s: a guard write got PSLVERR", item.name));
    checks().expect(release.complete_cycle == release_cycle, "scenario",
                    format("%s: RELEASE completed in cycle %lld, placed for %lld", item.name,
                           static_cast<long long>(release.complete_cycle), static_cast<long long>(release_cycle)));
    placed.push_back({item.name, on.complete_cycle, release.complete_cycle});

    bench.run(4 * ramp_pairs + 50);
    uint32_t status = firmware.read(HMP_GUARD_STATUS);
    if (item.takes) {
      checks().expect(bench.mute_rise_cycle.size() == mutes_before, "pa_mute",
                      format("%s: pa_mute rose in cycle %lld", item.name,
                             static_cast<long long>(bench.mute_rise_cycle.empty() ? -1 : bench.mute_rise_cycle.back())));
      checks().expect((status & 0x7Fu) == HMP_GUARD_STATUS_UNITY, "guard_status",
                      format("%s: GUARD_STATUS 0x%08x after the ramp turned round, expected UNITY alone", item.name,
                             status));
    } else {
      checks().expect(bench.mute_rise_cycle.size() == mutes_before + 1, "pa_mute",
                      item.name + std::string(": pa_mute did not rise, the trip did not take its course"));
      checks().expect((status & 0x7Fu) == (HMP_GUARD_STATUS_TRIPPED | HMP_GUARD_STATUS_MUTED | HMP_GUARD_CAUSE_PEAK),
                      "guard_status", format("%s: GUARD_STATUS 0x%08x, expected TRIPPED, MUTED and PEAK", item.name,
                                             status));
    }
    // a RELEASE that did not take leaves the guard muted, and a second one keeps the next case apart
    if (firmware.read(HMP_GUARD_STATUS) & HMP_GUARD_STATUS_TRIPPED) {
      ApbResult again = bench.apb(true, HMP_GUARD_CTRL, enable | HMP_GUARD_RELEASE);
      record_guard(firmware, GuardAction::kRelease, open, step, again);
      bench.run(4 * ramp_pairs + 50);
    }
    ApbResult off = bench.apb(true, HMP_GUARD_CTRL, 0);
    record_guard(firmware, GuardAction::kDisable, open, step, off);
  }

  while (bench.slots.size() < first + length) bench.run(50);
  Expected expected = drain_and_check(context, true);
  checks().expect(expected.guard_trips == std::size(cases) + 1, "guard_status",
                  format("the model counted %llu trips for %zu placed ones",
                         static_cast<unsigned long long>(expected.guard_trips), std::size(cases) + 1));

  // the trip and the turn round on the pairs the writes name
  const std::vector<int32_t>& gain = expected.guard.gain;
  for (size_t index = 0; index < placed.size(); index++) {
    const Placed& item = placed[index];
    uint64_t window = bench.act.beats_before(item.enable_cycle + 1);
    uint64_t trip = window + static_cast<uint64_t>(trip_samples / 2 - 1);
    uint64_t turn = bench.act.beats_before(item.release_cycle + 1);
    if (!checks().expect(turn + 2 < gain.size() && turn == trip + static_cast<uint64_t>(cases[index].pairs),
                         "scenario", format("%s: RELEASE pair %llu, trip pair %llu", item.name,
                                            static_cast<unsigned long long>(turn),
                                            static_cast<unsigned long long>(trip)))) {
      continue;
    }
    std::string text;
    std::string seen;
    for (uint64_t pair = trip - 1; pair <= turn + 2; pair++) {
      if (pair > trip + 3 && pair + 4 < turn) continue;
      text += format(" %llu:%d", static_cast<unsigned long long>(pair), gain[pair]);
      seen += format(" %llu:%d", static_cast<unsigned long long>(pair), seen_gain(bench, pair, gain[pair]));
    }
    checks().note(format("%s: ENABLE in cycle %lld, trip pair %llu, RELEASE in cycle %lld, model gains%s, seen%s",
                         item.name, static_cast<long long>(item.enable_cycle), static_cast<unsigned long long>(trip),
                         static_cast<long long>(item.release_cycle), text.c_str(), seen.c_str()));
    bool ok = gain[trip] == hmp::kUnityGain;
    int64_t want = hmp::kUnityGain;
    bool takes = cases[index].takes;
    for (uint64_t pair = trip + 1; pair <= turn + static_cast<uint64_t>(ramp_pairs) + 2 && pair < gain.size(); pair++) {
      want = pair < turn || !takes ? std::max<int64_t>(want - step, 0) : std::min<int64_t>(want + step, hmp::kUnityGain);
      ok &= gain[pair] == want;
      ok &= expected.guard.mute[pair] == (!takes && want == 0);
    }
    checks().expect(ok, "guard_gain",
                    format("%s: the gains from the trip pair %llu do not fall by one step per pair up to the RELEASE "
                           "pair %llu and rise from it (or fall on to a mute when it has no effect)",
                           item.name, static_cast<unsigned long long>(trip), static_cast<unsigned long long>(turn)));
  }
}

ScenarioRegistration registrations[] = {
    {"nco_spur", nco_spur},
    {"guard_release_in_ramp", guard_release_in_ramp},
};

}  // namespace
}  // namespace sim
