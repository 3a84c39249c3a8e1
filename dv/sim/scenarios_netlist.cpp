#include <cstdint>
#include <vector>

#include "check.h"
#include "hmp_regs.h"
#include "scenarios.h"
#include "signals.h"

namespace sim {
namespace {

// composite samples offered, more than any frame needs
constexpr size_t kSourceLength = 4096;
constexpr double kCarrierDbfs = -12.0;

// thresholds above the carrier rms, low enough that both stages run out of generators
constexpr double kStage1PaprDb = 4.0;
constexpr double kStage2PaprDb = 3.0;

constexpr int32_t kGainOut = 30000;
constexpr int kLutSpread = 300;
constexpr uint32_t kRampStep = 0x800;
constexpr uint32_t kHistPairs = 128;
constexpr int kHistShift = 22;
constexpr int64_t kDrainCycles = 300;

// peaks and hard clips of both stages, from the model over the whole stream
void count_peaks(Context& context, const Expected& expected) {
  std::vector<hmp::CfrEvent> events[2];
  for (const hmp::Commit& commit : expected.commits) {
    for (int stage = 0; stage < 2; stage++) {
      hmp::CfrEvent event;
      event.sample_index = 5 * commit.composite_index;
      event.config = commit.cfr[stage];
      event.table_flip = commit.table_flip[stage];
      event.table = commit.table[stage];
      events[stage].push_back(event);
    }
  }
  hmp::CfrResult first = hmp::run_cfr_stage(context.params, expected.chain.interp, events[0]);
  hmp::CfrResult second = hmp::run_cfr_stage(context.params, first.out, events[1]);
  checks().expect(first.out == expected.chain.cfr1 && second.out == expected.chain.cfr2, "scenario",
                  "the stage-by-stage model differs from the chain model");
  checks().note(format("CFR: stage 1 %zu pulses and %llu hard clips, stage 2 %zu pulses and %llu hard clips",
                       first.peaks.size(), static_cast<unsigned long long>(first.clips), second.peaks.size(),
                       static_cast<unsigned long long>(second.clips)));
  checks().expect(!first.peaks.empty() && !second.peaks.empty() && first.clips > 0 && second.clips > 0, "scenario",
                  "a stage started no pulse or hard-clipped no peak");
}

// The transmit path with a LUT, pulses and hard clips in both CFR stages, a guard trip and both histograms in one
// frame of traffic, for a replay on the gate netlist, where a cycle with samples flowing costs about a second.
// The tables are loaded while the stream carries zeros, and the carrier-off commit is armed as soon as the first
// one is over, so the traffic lasts exactly one frame (--frame) whatever the steps inside it take.
void netlist_trace(Context& context) {
  Bench& bench = context.bench;
  Firmware& firmware = context.firmware;
  bench.reset(8);
  firmware.check_identity(context.options.params_text);
  firmware.write(HMP_IRQ_ENABLE, 0xFF);
  firmware.irq_enable = 0xFF;

  // stimulus
  std::vector<hmp::Iq> source = ofdm(1200, kSourceLength, kCarrierDbfs, context.options.seed * 1000 + 3);
  bench.carrier[0].set_source(source);
  bench.carrier[0].set_gaps(0.0, 0);
  double carrier_rms = rms(source);
  uint32_t threshold1 = make_threshold(kStage1PaprDb, carrier_rms);
  uint32_t threshold2 = make_threshold(kStage2PaprDb, carrier_rms);
  checks().note(format("stimulus: 64-QAM OFDM at %.1f LSB rms, thresholds %u and %u", carrier_rms, threshold1,
                       threshold2));

  // predistorter, with branch 0 at one and a half times unity so that peaks saturate
  hmp::LutBank bank = random_bank(context.params, context.options.seed, kLutSpread);
  for (auto& entry : bank[0]) entry.i += hmp::kLutUnity / 2;
  firmware.load_lut(bank);
  firmware.lut_swap();
  firmware.set_dpd_enable(true);
  firmware.set_gain_out(kGainOut);

  // both stages and the carrier
  hmp::PulseTable pulse = make_pulse({0.0}, {18e6});
  firmware.load_pulse(0, pulse);
  firmware.load_pulse(1, pulse);
  firmware.set_cfr(3, threshold1, threshold2);
  firmware.set_carrier(0, 0, hmp::kUnityGain);
  firmware.set_carrier_enable(1);

  // guard limits ahead of the traffic, so the trip needs one write
  double power = carrier_rms * carrier_rms;
  hmp::GuardLimits peaks;
  peaks.window_log2 = 5;
  peaks.peak_limit = static_cast<uint32_t>(2.0 * power);
  peaks.peak_count = 2;
  firmware.set_guard_limits(peaks, kRampStep);

  firmware.commit();
  firmware.wait_commit();
  firmware.set_carrier_enable(0);
  firmware.commit();

  // stage-2 histogram, with a peak trip, its ramp to mute and a RELEASE while it counts
  firmware.start_histogram(false, kHistShift, kHistPairs);
  firmware.guard_action(GuardAction::kEnable);
  int64_t start = bench.cycle();
  while (!bench.pa_mute_now() && bench.cycle() - start < 400) bench.step();
  checks().expect(bench.pa_mute_now(), "scenario", "no guard trip reached pa_mute within 400 cycles");
  uint32_t status = firmware.read(HMP_GUARD_STATUS);
  checks().expect((status & 0x7Fu) == (HMP_GUARD_STATUS_TRIPPED | HMP_GUARD_STATUS_MUTED | HMP_GUARD_CAUSE_PEAK),
                  "guard_status", format("GUARD_STATUS 0x%08x after a peak trip", status));
  hmp::GuardLimits open;
  open.window_log2 = peaks.window_log2;
  firmware.set_guard_limits(open, kRampStep);
  firmware.guard_action(GuardAction::kRelease);
  firmware.wait_histogram(4000);
  status = firmware.read(HMP_GUARD_STATUS);
  checks().expect((status & 0x7Fu) == HMP_GUARD_STATUS_UNITY, "guard_status",
                  format("GUARD_STATUS 0x%08x after RELEASE and the ramp up", status));

  // DAC histogram across the end of the traffic
  firmware.start_histogram(true, kHistShift, kHistPairs);
  firmware.wait_histogram(4000);
  firmware.wait_commit();
  bench.run(kDrainCycles);

  // counters and the interrupt
  FinalCounts counts;
  counts.valid = true;
  counts.underflow[0] = firmware.read(HMP_UNDERFLOW0);
  counts.underflow[1] = firmware.read(HMP_UNDERFLOW1);
  counts.clips[0] = firmware.read(HMP_CFR1_CLIP_COUNT);
  counts.clips[1] = firmware.read(HMP_CFR2_CLIP_COUNT);
  counts.dac_saturated = firmware.read(HMP_DAC_SAT_COUNT);
  counts.guard_valid = true;
  counts.guard_trips = firmware.read(HMP_GUARD_TRIP_COUNT);
  uint32_t irq = firmware.read(HMP_IRQ_STATUS);
  const uint32_t raised = HMP_IRQ_CFR_CLIP | HMP_IRQ_DAC_SAT | HMP_IRQ_GUARD_TRIP;
  checks().expect((irq & raised) == raised && bench.irq_now(), "irq",
                  format("IRQ_STATUS 0x%08x and irq %d, expected CFR_CLIP, DAC_SAT and GUARD_TRIP with irq high", irq,
                         bench.irq_now()));
  firmware.clear_irq(irq);
  bench.run(2);
  checks().expect(!bench.irq_now() && firmware.read(HMP_IRQ_STATUS) == 0, "irq",
                  "irq or IRQ_STATUS still set after every bit was cleared");

  Expected expected = context.scoreboard.check(counts);
  checks().note(format("counts: underflow %u, hard clips %u %u, saturated %u, guard trips %u", counts.underflow[0],
                       counts.clips[0], counts.clips[1], counts.dac_saturated, counts.guard_trips));
  count_peaks(context, expected);
}

ScenarioRegistration registration("netlist_trace", netlist_trace);

}  // namespace
}  // namespace sim
