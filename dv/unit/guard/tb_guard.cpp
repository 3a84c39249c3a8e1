#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../common/tb_common.h"
#include "Vtb_guard.h"
#include "hmp_model.h"
#include "verilated.h"

namespace {

using hmp::Iq;
using tb::Abort;
using tb::expect_stimulus;
using tb::pack_pair;
using tb::unpack_iq;

constexpr int kActLatency = 10;
constexpr int kGuardLatency = 8;
constexpr int kDecisionStage = 6;
constexpr uint32_t kCausePower = 1;
constexpr uint32_t kCausePeak = 2;
constexpr uint64_t kWatchdogCycles = 400000;

std::string cases_path = "build/unit/cases/guard.txt";

// one pulse input, high in one cycle of the epoch
struct Pulses {
  bool release_mute = false;
  bool mute = false;
  bool hist_start = false;
  bool clear_counters = false;
  uint32_t clip = 0;
  uint32_t saturated = 0;
};

struct HistStart {
  int64_t cycle = 0;
  bool dac_source = false;
  int shift = 0;
  uint32_t pairs = 0;
};

struct HistResult {
  int64_t done_cycle = 0;
  uint32_t stamp = 0;
  std::array<uint32_t, 32> bins{};
};

class Bench : public tb::BenchBase<Vtb_guard> {
 public:
  Bench(const std::string& name, uint64_t seed, bool random_init) : BenchBase(seed, random_init), name_(name) {}

  // stimulus: source pairs, offered at the stage-2 output with the given valid probability
  void ensure(uint64_t pairs) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    while (source.size() < 2 * pairs) {
      source.push_back(tb::polar(amplitude * std::sqrt(unit(rng)), 6.283185307179586 * unit(rng)));
    }
  }

  void place(uint64_t sample, const Iq& value) {
    if (sample < 2 * cfr_pairs) {
      throw Abort("stimulus placed in the past");
    }
    ensure(sample / 2 + 1);
    source[sample] = value;
  }

  void reset(int cycles) {
    in_reset = true;
    for (int k = 0; k < cycles; ++k) {
      step();
    }
    // the unit leaves reset one cycle after its rst_n rises
    port_released = true;
    step();
    port_released = false;
    in_reset = false;
    epoch_cycle = 0;
    source.clear();
    cfr_pairs = 0;
    cfr_cycles.clear();
    in_samples.clear();
    in_cycles.clear();
    dac_samples.clear();
    dac_cycles.clear();
    dac_mute.clear();
    trip_cycles.clear();
    releases.clear();
    hist_starts.clear();
    hist_results.clear();
    pulses.clear();
    delay.assign(kActLatency, std::make_pair(false, uint64_t{0}));
    enable = false;
  }

  Pulses& at(int64_t cycle) {
    if (cycle < epoch_cycle) {
      throw Abort("pulse placed in the past");
    }
    return pulses[cycle];
  }

  void start_histogram(int64_t cycle, bool dac_source, int shift, uint32_t pairs) {
    at(cycle).hist_start = true;
    hist_starts.push_back(HistStart{cycle, dac_source, shift, pairs});
  }

  void step() {
    if (++test_cycles > watchdog_cycles) {
      throw Abort("cycle watchdog expired");
    }
    Pulses now;
    if (!in_reset) {
      auto found = pulses.find(epoch_cycle);
      if (found != pulses.end()) {
        now = found->second;
        pulses.erase(found);
      }
      if (now.hist_start) {
        const HistStart& start = hist_starts.back();
        hist_source = start.dac_source;
        hist_shift = start.shift;
        hist_len = start.pairs;
        for (const auto& pending : hist_starts) {
          if (pending.cycle == epoch_cycle) {
            hist_source = pending.dac_source;
            hist_shift = pending.shift;
            hist_len = pending.pairs;
          }
        }
      }
    }

    // streams: the predistorter output is the stage-2 output delayed by its latency
    bool cfr_valid = false;
    uint64_t cfr_data = 0;
    if (!in_reset && stream_on && offered(rng)) {
      ensure(cfr_pairs + 1);
      cfr_valid = true;
      cfr_data = pack_pair(source[2 * cfr_pairs], source[2 * cfr_pairs + 1]);
    }
    bool in_valid = false;
    uint64_t in_data = 0;
    if (!in_reset) {
      in_valid = delay.front().first;
      in_data = delay.front().second;
    }

    top->rst_n = (in_reset && !port_released) ? 0 : 1;
    top->cfr_valid = cfr_valid;
    top->cfr_data = cfr_data;
    top->in_valid = in_valid;
    top->in_data = in_data;
    top->cfg_enable = !in_reset && enable;
    top->cfg_mute = now.mute;
    top->cfg_release_mute = now.release_mute;
    top->cfg_window_log2 = limits.window_log2;
    top->cfg_power_limit = limits.power_limit;
    top->cfg_peak_limit = limits.peak_limit;
    top->cfg_peak_count = limits.peak_count;
    top->cfg_ramp_step = ramp_step;
    top->cfg_hist_source = hist_source;
    top->cfg_hist_start = now.hist_start;
    top->cfg_hist_shift = hist_shift;
    top->cfg_hist_len = hist_len;
    top->cfg_clear_counters = now.clear_counters;
    top->cfg_sample_index = static_cast<uint32_t>(in_samples.size());
    top->cfr_clip = now.clip;
    top->dpd_saturated = now.saturated;

    falling_edge();
    const bool dac_valid = top->dac_valid;
    const uint64_t dac_data = top->dac_data;
    const bool pa_mute = top->pa_mute;
    const bool trip = top->cfg_trip;
    const bool hist_done = top->cfg_hist_done;
    status.tripped = top->cfg_tripped;
    status.cause = top->cfg_cause;
    status.trip_count = top->cfg_trip_count;
    status.sat_count = top->cfg_sat_count;
    status.clip_count = top->cfg_clip_count;
    status.hist_busy = top->cfg_hist_busy;
    const uint32_t stamp = top->cfg_hist_stamp;

    // The leaves hold no driven value before the first edge, so that edge is not checked.
    context->assertOn(leaf_known);
    rising_edge();
    leaf_known = true;
    check_assertions(tb::epoch_place(in_reset, epoch_cycle));

    const bool unit_in_reset = leaf_low;
    leaf_low = top->rst_n == 0;
    if (in_reset) {
      if (unit_in_reset && !pa_mute) {
        fail_once(reset_failed, "pa_mute low during reset");
      }
      return;
    }
    if (epoch_cycle == 0 && (pa_mute || dac_valid)) {
      fail("pa_mute or dac_valid high in cycle 0");
    }

    if (cfr_valid) {
      cfr_cycles.push_back(epoch_cycle);
      ++cfr_pairs;
    }
    if (in_valid) {
      in_samples.push_back(unpack_iq(static_cast<uint32_t>(in_data)));
      in_samples.push_back(unpack_iq(static_cast<uint32_t>(in_data >> 32)));
      in_cycles.push_back(epoch_cycle);
    }
    delay.pop_front();
    delay.emplace_back(cfr_valid, cfr_data);
    if (dac_valid) {
      dac_samples.push_back(unpack_iq(static_cast<uint32_t>(dac_data)));
      dac_samples.push_back(unpack_iq(static_cast<uint32_t>(dac_data >> 32)));
      dac_cycles.push_back(epoch_cycle);
      dac_mute.push_back(pa_mute);
    }
    if (trip) {
      trip_cycles.push_back(epoch_cycle);
    }
    if (hist_done) {
      HistResult result;
      result.done_cycle = epoch_cycle;
      result.stamp = stamp;
      for (int bin = 0; bin < 32; ++bin) {
        const int word = (bin * 24) / 32;
        const int offset = (bin * 24) % 32;
        uint64_t bits = top->cfg_hist_bins[word];
        if (offset > 8) {
          bits |= static_cast<uint64_t>(top->cfg_hist_bins[word + 1]) << 32;
        }
        result.bins[bin] = static_cast<uint32_t>((bits >> offset) & 0xFFFFFF);
      }
      hist_results.push_back(result);
    }
    ++epoch_cycle;
  }

  void run(int64_t cycles) {
    for (int64_t k = 0; k < cycles; ++k) {
      step();
    }
  }

  void run_to(int64_t cycle) {
    while (epoch_cycle < cycle) {
      step();
    }
  }

  // cycles in which pair `pair` of the stream is at the guard input, if it has arrived
  int64_t in_cycle(uint64_t pair) const { return pair < in_cycles.size() ? in_cycles[pair] : -1; }

  // the pair that enters the guard first in or after `cycle`
  uint64_t first_pair_from(int64_t cycle) const {
    return static_cast<uint64_t>(std::lower_bound(in_cycles.begin(), in_cycles.end(), cycle) - in_cycles.begin());
  }

  // drains the pipeline with no new pairs
  void drain() {
    stream_on = false;
    run(kActLatency + kGuardLatency + 8);
    stream_on = true;
  }

  // checks every DAC pair against the model gain for the given events, and pa_mute, which drops in the
  // cycle after a release while the pairs already in the guard still carry zero gain
  void check_dac(const std::vector<hmp::GuardEvent>& events) {
    const hmp::GuardResult model = hmp::run_guard(in_samples, ramp_step, events);
    if (dac_samples.size() != in_samples.size()) {
      fail("DAC carried " + std::to_string(dac_samples.size()) + " samples, the guard input " +
           std::to_string(in_samples.size()));
    }
    int reported = 0;
    for (size_t n = 0; n < std::min(dac_samples.size(), model.dac.size()); ++n) {
      if (dac_samples[n] != model.dac[n] && reported++ < 5) {
        fail("DAC sample " + std::to_string(n) + " " + tb::text(dac_samples[n]) + ", model " +
             tb::text(model.dac[n]) + " with gain " + std::to_string(model.gain[n / 2]));
      }
    }
    for (size_t pair = 0; pair < dac_cycles.size() && pair < model.mute.size(); ++pair) {
      bool expected = model.mute[pair];
      for (int64_t release : releases) {
        if (in_cycles[pair] <= release && release < dac_cycles[pair]) {
          expected = false;
        }
      }
      if (dac_mute[pair] != expected) {
        fail("pa_mute " + std::to_string(dac_mute[pair]) + " with pair " + std::to_string(pair) +
             " on dac_data, expected " + std::to_string(expected));
        break;
      }
    }
    for (size_t pair = 0; pair < dac_cycles.size() && pair < in_cycles.size(); ++pair) {
      if (dac_cycles[pair] - in_cycles[pair] != kGuardLatency) {
        fail("pair " + std::to_string(pair) + " took " + std::to_string(dac_cycles[pair] - in_cycles[pair]) +
             " cycles through the guard");
        break;
      }
    }
  }

  // checks every finished histogram against the model bins and the stamp rule
  void check_histograms(size_t expected_count) {
    const hmp::GuardResult model = hmp::run_guard(in_samples, ramp_step, last_events);
    size_t result_index = 0;
    for (size_t k = 0; k < hist_starts.size(); ++k) {
      const HistStart& start = hist_starts[k];
      while (result_index < hist_results.size() && hist_results[result_index].done_cycle <= start.cycle) {
        ++result_index;
      }
      const bool restarted = k + 1 < hist_starts.size() && (result_index >= hist_results.size() ||
                                                           hist_starts[k + 1].cycle < hist_results[result_index].done_cycle);
      if (restarted) {
        continue;
      }
      if (result_index >= hist_results.size()) {
        fail("histogram started in cycle " + std::to_string(start.cycle) + " never finished");
        return;
      }
      const HistResult& result = hist_results[result_index++];
      const std::vector<int64_t>& cycles = start.dac_source ? dac_cycles : cfr_cycles;
      const uint64_t stamp = hmp::histogram_stamp(cycles, start.cycle);
      if (result.stamp != static_cast<uint32_t>(stamp)) {
        fail(std::string(start.dac_source ? "DAC" : "CFR") + " histogram started in cycle " +
             std::to_string(start.cycle) + ": HIST_TS " + std::to_string(result.stamp) + ", expected " +
             std::to_string(stamp));
      }
      const std::vector<Iq>& stream = start.dac_source ? model.dac : source;
      if (stamp + 2ull * start.pairs > (start.dac_source ? model.dac.size() : 2 * cfr_pairs)) {
        fail("histogram runs past the recorded stream");
        continue;
      }
      const auto bins = hmp::histogram(stream, stamp, 2ull * start.pairs, start.shift);
      for (int bin = 0; bin < 32; ++bin) {
        if (bins[bin] != result.bins[bin]) {
          fail("histogram from cycle " + std::to_string(start.cycle) + " bin " + std::to_string(bin) + ": " +
               std::to_string(result.bins[bin]) + ", model " + std::to_string(bins[bin]));
          break;
        }
      }
    }
    if (hist_results.size() != expected_count) {
      fail(std::to_string(hist_results.size()) + " histograms finished, expected " + std::to_string(expected_count));
    }
  }

  struct Status {
    bool tripped = false;
    uint32_t cause = 0;
    uint32_t trip_count = 0;
    uint32_t sat_count = 0;
    uint64_t clip_count = 0;
    bool hist_busy = false;
  };

  std::string name_;

  bool in_reset = false;
  // rst_n driven high again while the unit is still in reset, and the unit's own reset
  bool port_released = false;
  bool leaf_low = false;
  bool leaf_known = false;
  bool reset_failed = false;
  uint64_t test_cycles = 0;
  uint64_t watchdog_cycles = kWatchdogCycles;
  int64_t epoch_cycle = 0;

  double amplitude = 6000.0;
  std::bernoulli_distribution offered{1.0};
  bool stream_on = true;
  std::vector<Iq> source;
  uint64_t cfr_pairs = 0;
  std::vector<int64_t> cfr_cycles;
  std::deque<std::pair<bool, uint64_t>> delay = std::deque<std::pair<bool, uint64_t>>(kActLatency);
  std::vector<Iq> in_samples;
  std::vector<int64_t> in_cycles;
  std::vector<Iq> dac_samples;
  std::vector<int64_t> dac_cycles;
  std::vector<bool> dac_mute;
  std::vector<int64_t> trip_cycles;
  std::vector<int64_t> releases;
  std::map<int64_t, Pulses> pulses;
  std::vector<HistStart> hist_starts;
  std::vector<HistResult> hist_results;
  std::vector<hmp::GuardEvent> last_events;

  bool enable = false;
  hmp::GuardLimits limits;
  uint32_t ramp_step = 0x100;
  bool hist_source = false;
  int hist_shift = 0;
  uint32_t hist_len = 0;
  Status status;
};

// the guard measures from the pair that enters in the first cycle with ENABLE high
uint64_t enable_guard(Bench& bench, const hmp::GuardLimits& limits) {
  bench.limits = limits;
  bench.enable = true;
  return bench.first_pair_from(bench.epoch_cycle);
}

// the pair that a trip condition first fires in, with its cause, as the model finds it
hmp::GuardCondition first_condition(Bench& bench, uint64_t start_pair) {
  const auto conditions = hmp::guard_conditions(bench.source, start_pair, bench.limits);
  if (conditions.empty()) {
    throw Abort("stimulus gives no trip");
  }
  return conditions.front();
}

// cycle in which a pair takes its gain decision, where counters see its trip
int64_t decision_cycle(Bench& bench, uint64_t pair) {
  const int64_t cycle = bench.in_cycle(pair);
  if (cycle < 0) {
    throw Abort("pair not yet at the guard");
  }
  return cycle + kDecisionStage;
}

void run_until_pair(Bench& bench, uint64_t pair) {
  while (bench.in_cycle(pair) < 0) {
    bench.step();
  }
}

void expect_status(Bench& bench, bool tripped, uint32_t cause, uint32_t trips, const std::string& when) {
  if (bench.status.tripped != tripped || bench.status.cause != cause || bench.status.trip_count != trips) {
    bench.fail(when + ": tripped " + std::to_string(bench.status.tripped) + ", cause " +
               std::to_string(bench.status.cause) + ", trips " + std::to_string(bench.status.trip_count) +
               "; expected " + std::to_string(tripped) + ", " + std::to_string(cause) + ", " + std::to_string(trips));
  }
}

void expect_counters(Bench& bench, uint32_t trips, uint32_t saturated, uint32_t clip0, uint32_t clip1,
                     const std::string& when) {
  const uint32_t count0 = static_cast<uint32_t>(bench.status.clip_count);
  const uint32_t count1 = static_cast<uint32_t>(bench.status.clip_count >> 32);
  if (bench.status.trip_count != trips || bench.status.sat_count != saturated || count0 != clip0 || count1 != clip1) {
    bench.fail(when + ": trips " + std::to_string(bench.status.trip_count) + ", saturated " +
               std::to_string(bench.status.sat_count) + ", clips " + std::to_string(count0) + " " +
               std::to_string(count1) + "; expected " + std::to_string(trips) + ", " + std::to_string(saturated) +
               ", " + std::to_string(clip0) + ", " + std::to_string(clip1));
  }
}

// runs until the decision of a tripping pair has reached the status
void expect_trip(Bench& bench, uint64_t pair, uint32_t cause, uint32_t trips, const std::string& when) {
  run_until_pair(bench, pair);
  bench.run(kDecisionStage + 2);
  expect_status(bench, true, cause, trips, when);
}

void expect_trip_pulses(Bench& bench, size_t count) {
  if (bench.trip_cycles.size() != count) {
    bench.fail(std::to_string(bench.trip_cycles.size()) + " trip pulses, expected " + std::to_string(count));
  }
}

// low-level traffic ahead of the guard enable
void quiet_traffic(Bench& bench) {
  bench.reset(2);
  bench.amplitude = 200.0;
  bench.run(40);
}

uint64_t start_guard(Bench& bench, const hmp::GuardLimits& limits) {
  const uint64_t start = enable_guard(bench, limits);
  bench.run(1);
  return start;
}

// histogram runs leave the DAC samples unchecked against trips
void check_histograms_only(Bench& bench, size_t count) {
  bench.drain();
  bench.last_events.clear();
  bench.check_dac({});
  bench.check_histograms(count);
}

Iq quiet(int32_t value) { return Iq{value, 0}; }

// tests

void test_reset_state(Bench& bench) {
  bench.reset(3);
  bench.run(200);
  bench.drain();
  bench.check_dac({});
  expect_status(bench, false, 0, 0, "after reset");
}

// the trip, saturation and clip counters read 0 from the first cycle after reset
void test_counters_reset(Bench& bench) {
  bench.reset(3);
  bench.run(2);
  expect_counters(bench, 0, 0, 0, 0, "after reset");
}

// power and peak fire in the same pair: one trip with both causes
void test_both_causes_same_pair(Bench& bench) {
  quiet_traffic(bench);
  const uint64_t start = start_guard(bench, {4, 200000, 1000000000, 0});

  // one large sample ends the fifth window and carries its mean over the limit
  const uint64_t last = start + 5 * 8 - 1;
  bench.place(2 * last + 1, Iq{32767, 32767});
  bench.ensure(last + 400);
  const auto condition = first_condition(bench, start);
  expect_stimulus(bench, condition.pair == last && condition.cause == (kCausePower | kCausePeak),
                  "both causes in one pair");
  run_until_pair(bench, last + 100);
  expect_status(bench, true, kCausePower | kCausePeak, 1, "after two trip conditions in one pair");
  expect_trip_pulses(bench, 1);
  bench.drain();
  bench.check_dac({hmp::GuardEvent{condition.pair + 1, hmp::GuardEvent::kRampDown}});
}

// a peak trip early in a window and the power rule at its end: one trip, both causes
void test_both_causes_one_window(Bench& bench) {
  quiet_traffic(bench);
  const hmp::GuardLimits limits{5, 150000000, 1000000000, 0};
  const uint64_t start = start_guard(bench, limits);
  const uint64_t peak_pair = start + 32 + 3;
  bench.place(2 * peak_pair, Iq{32767, 32767});
  for (uint64_t pair = peak_pair + 1; pair < start + 48; ++pair) {
    bench.place(2 * pair, Iq{20000, 20000});
    bench.place(2 * pair + 1, Iq{-20000, 20000});
  }
  bench.ensure(start + 600);
  const auto conditions = hmp::guard_conditions(bench.source, start, limits);
  expect_stimulus(bench,
                  conditions.size() >= 2 && conditions[0].pair == peak_pair && conditions[0].cause == kCausePeak &&
                      conditions[1].pair == start + 47 && conditions[1].cause == kCausePower,
                  "a peak trip and a power trip in one window");
  expect_trip(bench, peak_pair, kCausePeak, 1, "after the peak trip");
  run_until_pair(bench, start + 80);
  expect_status(bench, true, kCausePower | kCausePeak, 1, "after the power trip in the same window");
  expect_trip_pulses(bench, 1);
  bench.drain();
  bench.check_dac({hmp::GuardEvent{peak_pair + 1, hmp::GuardEvent::kRampDown}});
}

// CLEAR_COUNTERS in the cycle of a counted trip, a clip and a saturation keeps those events
void test_clear_same_cycle(Bench& bench) {
  quiet_traffic(bench);
  for (int64_t k = 0; k < 6; ++k) {
    bench.at(bench.epoch_cycle + 2 * k).clip = 3;
    bench.at(bench.epoch_cycle + 2 * k + 1).saturated = 3;
  }
  hmp::GuardLimits limits;
  limits.window_log2 = 4;
  limits.peak_limit = 1000000000;
  limits.peak_count = 0;
  const uint64_t start = start_guard(bench, limits);
  const uint64_t peak_pair = start + 40;
  bench.place(2 * peak_pair + 1, Iq{32767, 32767});
  bench.ensure(start + 300);
  run_until_pair(bench, peak_pair);
  const int64_t cycle = decision_cycle(bench, peak_pair);
  Pulses& pulse = bench.at(cycle);
  pulse.clear_counters = true;
  pulse.clip = 1;
  pulse.saturated = 3;
  bench.run_to(cycle + 4);
  expect_counters(bench, 1, 2, 1, 0, "after CLEAR_COUNTERS with events in its cycle");
  expect_status(bench, true, kCausePeak, 1, "after the trip");
}

// HIST_START while busy restarts with cleared bins
void test_hist_restart(Bench& bench) {
  bench.reset(2);
  bench.amplitude = 9000.0;
  bench.run(60);
  bench.start_histogram(bench.epoch_cycle + 5, false, 20, 400);
  bench.run(200);
  bench.start_histogram(bench.epoch_cycle, true, 19, 300);
  bench.run(100);
  bench.start_histogram(bench.epoch_cycle, false, 21, 50);
  bench.run(400);
  if (bench.status.hist_busy) {
    bench.fail("histogram still busy");
  }
  bench.start_histogram(bench.epoch_cycle, true, 22, 64);
  bench.run(200);
  check_histograms_only(bench, 2);
}

// histograms started while the source is not valid: after reset, before the predistorter output, in gaps
void test_hist_gap(Bench& bench) {
  for (int round = 0; round < 4; ++round) {
    bench.reset(2 + round);
    bench.amplitude = 4000.0 + 3000.0 * round;
    bench.offered = std::bernoulli_distribution(round == 0 ? 1.0 : 0.55);
    const bool dac_source = round % 2 == 1;
    bench.start_histogram(round, dac_source, 18, 64);
    bench.run(400);
    bench.start_histogram(bench.epoch_cycle + 3, !dac_source, 18, 100);
    bench.run(600);
    bench.drain();
    bench.start_histogram(bench.epoch_cycle, dac_source, 18, 40);
    bench.run(400);
    check_histograms_only(bench, 3);
  }
  bench.offered = std::bernoulli_distribution(1.0);
}

// RELEASE in the ramp to mute turns the ramp at the first pair after the write, and pa_mute stays low
// even when the gain reaches zero in a pair that entered before the write
void test_release_in_ramp(Bench& bench) {
  const uint32_t steps[] = {0x100, 0x800, 0x800};
  const double offered[] = {1.0, 1.0, 0.7};
  for (int round = 0; round < 3; ++round) {
    bench.reset(2 + round);
    bench.offered = std::bernoulli_distribution(offered[round]);
    bench.ramp_step = steps[round];
    bench.amplitude = 6000.0;
    bench.run(60);

    const int64_t mute = bench.epoch_cycle;
    bench.at(mute).mute = true;
    bench.run(1);
    const uint64_t tripped_pair = bench.first_pair_from(mute - kDecisionStage);
    const uint64_t first_down = tripped_pair + 1;
    const uint64_t last_pair = first_down + (round == 0 ? 30 : 7);
    run_until_pair(bench, last_pair);
    const int64_t release = round == 0 ? bench.epoch_cycle : std::max(bench.epoch_cycle, bench.in_cycle(last_pair) + 1);
    bench.run_to(release);
    bench.at(release).release_mute = true;
    bench.releases.push_back(release);
    bench.run(2);
    expect_status(bench, false, 0, 0, "after a release in the ramp");
    bench.run(200);
    bench.drain();
    const uint64_t first_up = bench.first_pair_from(release + 1);
    bench.check_dac({{first_down, hmp::GuardEvent::kRampDown}, {first_up, hmp::GuardEvent::kRampUp}});
    if (std::find(bench.dac_mute.begin(), bench.dac_mute.end(), true) != bench.dac_mute.end()) {
      bench.fail("pa_mute rose in round " + std::to_string(round) + " although RELEASE came in the ramp");
    }
  }
  bench.offered = std::bernoulli_distribution(1.0);
}

// trips, ramps and releases on random traffic with gaps, against the model's trip rules
void test_random(Bench& bench) {
  bench.reset(1 + static_cast<int>(bench.rng() % 4));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  bench.offered = std::bernoulli_distribution(0.6 + 0.4 * unit(bench.rng));
  bench.ramp_step = 0x400 + static_cast<uint32_t>(bench.rng() % 0x800);
  bench.amplitude = 5000.0;
  bench.run(80);

  const hmp::GuardLimits limits{5, 14000000, 600000000, 1};
  uint64_t window_start = enable_guard(bench, limits);
  std::vector<hmp::GuardEvent> events;
  uint32_t trips = 0;
  for (int attempt = 0; attempt < 12 && trips < 5; ++attempt) {
    bench.amplitude = 2000.0 + 5000.0 * unit(bench.rng);
    bench.ensure(window_start + 2000);
    const auto conditions = hmp::guard_conditions(bench.source, window_start, limits);
    if (conditions.empty() || conditions.front().pair > window_start + 1500) {
      for (uint64_t pair = window_start + 100; pair < window_start + 108; ++pair) {
        bench.place(2 * pair, Iq{30000, 0});
      }
      continue;
    }
    const auto trip = conditions.front();
    events.push_back(hmp::GuardEvent{trip.pair + 1, hmp::GuardEvent::kRampDown});
    ++trips;
    run_until_pair(bench, trip.pair + 1);
    bench.run(kDecisionStage + 2);
    if (!bench.status.tripped || (bench.status.cause & trip.cause) != trip.cause) {
      bench.fail("trip " + std::to_string(trips) + ": cause " + std::to_string(bench.status.cause) +
                 " after a trip with cause " + std::to_string(trip.cause));
    }
    bench.run(100 + static_cast<int64_t>(bench.rng() % 400));
    if (bench.status.trip_count != trips) {
      bench.fail("trip count " + std::to_string(bench.status.trip_count) + ", expected " + std::to_string(trips));
    }

    // the last release also disables the guard, so that no trip follows unmodelled
    const int64_t release = bench.epoch_cycle;
    bench.at(release).release_mute = true;
    bench.releases.push_back(release);
    if (trips == 5) {
      bench.enable = false;
    }
    bench.run(1 + kActLatency);
    window_start = bench.first_pair_from(release + 1);
    events.push_back(hmp::GuardEvent{window_start, hmp::GuardEvent::kRampUp});
  }
  bench.enable = false;
  bench.run(40);
  bench.drain();
  bench.check_dac(events);
  if (bench.trip_cycles.size() != trips) {
    bench.fail(std::to_string(bench.trip_cycles.size()) + " trip pulses for " + std::to_string(trips) + " trips");
  }
  expect_stimulus(bench, trips >= 3, "three trips");
  bench.note = std::to_string(trips) + " trips";
}

// trips, MUTE and RELEASE while the gain ramps up, MUTE while muted, and RELEASE of every combined cause
void test_ramp_up_corners(Bench& bench) {
  bench.ramp_step = 0x100;
  quiet_traffic(bench);
  const hmp::GuardLimits limits{4, 200000, 1000000000, 0};
  uint64_t window_start = start_guard(bench, limits);
  std::vector<hmp::GuardEvent> events;
  constexpr int64_t kRampPairs = 16384 / 0x100;

  auto mute = [&]() {
    const int64_t cycle = bench.epoch_cycle;
    bench.at(cycle).mute = true;
    bench.run(1);
    return bench.first_pair_from(cycle - kDecisionStage);
  };
  auto release = [&]() {
    const int64_t cycle = bench.epoch_cycle;
    bench.at(cycle).release_mute = true;
    bench.releases.push_back(cycle);
    bench.run(2);
    const uint64_t first_up = bench.first_pair_from(cycle + 1);
    events.push_back({first_up, hmp::GuardEvent::kRampUp});
    return first_up;
  };
  // a sample in the last pair of the first window from `window` on that is still to come
  auto condition_at = [&](uint64_t start, uint64_t window, uint32_t cause) {
    while (start + 8 * window + 7 < bench.cfr_pairs + 2) {
      ++window;
    }
    const uint64_t pair = start + 8 * window + 7;
    bench.place(2 * pair + 1, cause == kCausePower ? Iq{3000, 3000} : Iq{32767, 32767});
    bench.ensure(pair + 200);
    return pair;
  };
  auto expect_condition = [&](uint64_t start, uint64_t pair, uint32_t cause, const std::string& what) {
    const auto conditions = hmp::guard_conditions(bench.source, start, limits);
    const bool found = std::any_of(conditions.begin(), conditions.end(), [&](const hmp::GuardCondition& c) {
      return c.pair == pair && c.cause == cause;
    });
    expect_stimulus(bench, found && conditions.front().pair >= pair, what);
  };

  // firmware mute from unity, then power and peak while muted, and MUTE again
  const uint64_t muted_pair = mute();
  events.push_back({muted_pair + 1, hmp::GuardEvent::kRampDown});
  run_until_pair(bench, muted_pair + kRampPairs + 4);
  const uint64_t both_pair = condition_at(window_start, 0, kCausePower | kCausePeak);
  expect_trip(bench, both_pair, 7, 0, "power and peak while muted");
  mute();
  bench.run(4);
  expect_status(bench, true, 7, 0, "MUTE while muted");

  // power trip in the ramp up, released with the firmware cause added
  window_start = release();
  expect_status(bench, false, 0, 0, "after the release of every cause");
  const uint64_t power_pair = condition_at(window_start, 1, kCausePower);
  expect_condition(window_start, power_pair, kCausePower, "a power condition in the ramp up");
  events.push_back({power_pair + 1, hmp::GuardEvent::kRampDown});
  expect_trip(bench, power_pair, kCausePower, 1, "power trip in the ramp up");
  run_until_pair(bench, power_pair + 8);
  mute();
  bench.run(4);
  expect_status(bench, true, kCausePower | 4, 1, "MUTE after a power trip");

  // MUTE in the ramp up, then RELEASE in the ramp up, which has no effect
  window_start = release();
  run_until_pair(bench, window_start + 10);
  const uint64_t ramp_mute = mute();
  events.push_back({ramp_mute + 1, hmp::GuardEvent::kRampDown});
  bench.run(4);
  expect_status(bench, true, 4, 1, "MUTE in the ramp up");
  run_until_pair(bench, ramp_mute + 6);
  window_start = release();
  run_until_pair(bench, window_start + 3);
  bench.at(bench.epoch_cycle).release_mute = true;
  bench.run(3);
  expect_status(bench, false, 0, 1, "RELEASE in the ramp up");

  // power and peak in one pair of the ramp up
  const uint64_t both_up = condition_at(window_start, 1, kCausePower | kCausePeak);
  expect_condition(window_start, both_up, kCausePower | kCausePeak, "power and peak in the ramp up");
  events.push_back({both_up + 1, hmp::GuardEvent::kRampDown});
  expect_trip(bench, both_up, kCausePower | kCausePeak, 2, "power and peak trip in the ramp up");
  run_until_pair(bench, both_up + 20);
  release();
  bench.enable = false;
  bench.run(kRampPairs + 40);
  bench.drain();
  bench.check_dac(events);
  // the two conditions and the two mutes of an untripped guard each raise GUARD_TRIP, the mute while muted not
  expect_trip_pulses(bench, 4);
}

// WINDOW_LOG2 above 20 measures over 2^20 samples
void test_window_limit(Bench& bench) {
  bench.watchdog_cycles = 700000;
  quiet_traffic(bench);
  const hmp::GuardLimits limits{31, 100, 1000000000, 1000};
  const uint64_t start = start_guard(bench, limits);
  const uint64_t last = start + (uint64_t{1} << 19) - 1;
  bench.ensure(last + 100);
  hmp::GuardLimits clamped = limits;
  clamped.window_log2 = 20;
  const auto conditions = hmp::guard_conditions(bench.source, start, clamped);
  expect_stimulus(bench, !conditions.empty() && conditions.front().pair == last, "a power trip in the first window");
  run_until_pair(bench, last);
  bench.run(kDecisionStage - 1);
  expect_status(bench, false, 0, 0, "before the end of the 2^20-sample window");
  bench.run(3);
  expect_status(bench, true, kCausePower, 1, "at the end of the 2^20-sample window");
  bench.run(kActLatency + 100);
  bench.drain();
  bench.check_dac({hmp::GuardEvent{last + 1, hmp::GuardEvent::kRampDown}});
}

// a bin saturates at 2^24 - 1 when every sample of a long histogram falls into it
void test_hist_saturation(Bench& bench) {
  bench.reset(2);
  bench.amplitude = 3000.0;
  bench.watchdog_cycles = 9000000;
  bench.run(20);
  const uint32_t pairs = (1u << 23) + 5;
  bench.start_histogram(bench.epoch_cycle, false, 31, pairs);
  bench.run(pairs + 40);
  bench.drain();
  bench.last_events.clear();
  bench.check_histograms(1);
  if (bench.hist_results.size() == 1 && bench.hist_results[0].bins[0] != 0xFFFFFF) {
    bench.fail("bin 0 holds " + std::to_string(bench.hist_results[0].bins[0]) + ", expected 16777215");
  }
}

const tb::Test<Bench> kTests[] = {
    {"reset_state", test_reset_state, 1, false},
    {"both_causes_same_pair", test_both_causes_same_pair, 2, false},
    {"both_causes_one_window", test_both_causes_one_window, 3, false},
    {"clear_same_cycle", test_clear_same_cycle, 4, false},
    {"hist_restart", test_hist_restart, 5, false},
    {"hist_gap", test_hist_gap, 6, false},
    {"release_in_ramp", test_release_in_ramp, 9, false},
    {"counters_reset", test_counters_reset, 10, false},
    {"random_init", test_random, 7, true},
    {"random_traffic", test_random, 8, false},
    {"ramp_up_corners", test_ramp_up_corners, 10, false},
    {"window_limit", test_window_limit, 11, false},
    {"hist_saturation", test_hist_saturation, 12, false},
};

}  // namespace

int main(int argc, char** argv) { return tb::run_tests(argc, argv, kTests, cases_path, "guard"); }
