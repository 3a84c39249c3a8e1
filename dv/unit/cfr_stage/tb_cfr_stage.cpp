#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <memory>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_cfr_stage.h"
#include "hmp_model.h"
#include "../common/tb_common.h"
#include "../common/tb_coverage.h"
#include "verilated.h"

#ifndef HMP_NUM_CPG
#define HMP_NUM_CPG 4
#endif

namespace {

using hmp::Iq;
using hmp::PulseTable;

constexpr int kNumCpg = HMP_NUM_CPG;
constexpr int kTaps = hmp::kPulseTaps;
constexpr int kWindowAckLimit = 130;
constexpr int kLatencyLimit = 512;
constexpr int kMarkMargin = 8;
constexpr int kDrainPairs = 640;
constexpr uint64_t kWatchdogCycles = 600000;

std::string cases_path = "build/unit/cases/cfr_stage.txt";

using tb::Abort;
using tb::expect_stimulus;
using tb::pack_iq;
using tb::polar;
using tb::text;
using tb::unpack_iq;

int64_t power(const Iq& x) { return int64_t{x.i} * x.i + int64_t{x.q} * x.q; }

// raised-cosine windowed pulse with a small quadrature part
PulseTable smooth_table(double peak, double rotation) {
  PulseTable table{};
  for (int t = 0; t < kTaps; ++t) {
    const double offset = t - hmp::kPulseCenter;
    const double window = 0.5 + 0.5 * std::cos(M_PI * offset / 128.0);
    const double shape = offset == 0 ? 1.0 : std::sin(0.3 * M_PI * offset) / (0.3 * M_PI * offset);
    table[t] = polar(peak * window * shape, rotation);
  }
  return table;
}

PulseTable random_table(std::mt19937_64& rng) {
  std::uniform_int_distribution<int32_t> tap(-32768, 32767);
  PulseTable table{};
  for (auto& entry : table) {
    entry = Iq{tap(rng), tap(rng)};
  }
  return table;
}

struct WindowOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int gap = 1;
};

class Bench : public tb::BenchBase<Vtb_cfr_stage> {
 public:
  Bench(const std::string& name, uint64_t seed, bool random_init)
      : BenchBase(seed, random_init), name_(name), seed_(seed), noise_rng(seed + 11) {
    params.num_cpg = kNumCpg;
  }

  // stimulus stream
  void ensure(uint64_t samples) {
    std::uniform_int_distribution<int32_t> noise(-noise_amplitude, noise_amplitude);
    while (stream.size() < samples) {
      stream.push_back(Iq{noise(noise_rng), noise(noise_rng)});
    }
  }

  void place(uint64_t sample, const Iq& value) {
    if (sample < 2 * fed_pairs) {
      throw Abort("stimulus placed in the past at sample " + std::to_string(sample));
    }
    ensure(sample + 1);
    stream[sample] = value;
  }

  // configuration seen by the stage
  void set_config(bool enable, uint32_t thresh) {
    if (commit_window_open()) {
      throw Abort("configuration changed while a marker is in flight");
    }
    drive_enable = enable;
    drive_thresh = thresh;
  }

  bool commit_window_open() const { return pending_mark >= 0 || marks_in_flight > 0; }

  // Reset held for `cycles`, then a new epoch starts with cycle 0. The stage registers rst_n in its reset
  // leaves, so it enters and leaves reset one cycle after rst_n falls and rises. A window request in
  // flight is held through the first cycle of a low rst_n, as the register file holds it, and the
  // cycle after rst_n rises still belongs to the reset.
  void reset(int cycles) {
    in_reset = true;
    reset_cycles = 0;
    for (int k = 0; k < cycles; ++k) {
      step();
      window_busy = false;
      window_setup = false;
      window_queue.clear();
    }
    releasing = true;
    step();
    releasing = false;
    in_reset = false;
    new_epoch();
  }

  void new_epoch() {
    epoch_cycle = 0;
    stream.clear();
    fed_pairs = 0;
    out.clear();
    in_marks.clear();
    out_marks.clear();
    events.clear();
    clip_pulses = 0;
    first_out_cycle = -1;
    pending_mark = -1;
    marks_in_flight = 0;
    window_queue.clear();
    window_busy = false;
    window_setup = false;
    window_gap = 0;
    last_ack_cycle = -1000;
    shadow_known.fill(false);
    written.fill(false);
    active_known = false;
    expect_table_valid = false;
    expect_table_error = false;
    status_stable_from = 0;
    drive_enable = false;
    drive_thresh = 0xFFFF;
  }

  void step() {
    if (++test_cycles > kWatchdogCycles) {
      throw Abort("cycle watchdog expired");
    }

    // drive inputs
    top->rst_n = (in_reset && !releasing) ? 0 : 1;
    top->cfg_enable = drive_enable;
    top->cfg_thresh = drive_thresh;
    if (!in_reset) {
      ensure(2 * fed_pairs + 2);
    }
    const bool mark_now = tb::drive_stream(*top, !in_reset, stream, fed_pairs, pending_mark);
    drive_window();

    falling_edge();

    // sample outputs at the edge
    const bool out_valid = top->out_valid;
    const uint64_t out_data = top->out_data;
    const bool out_mark = top->out_mark;
    const bool clip = top->cfg_clip;
    const bool ack = top->win_ack;
    const bool err = top->win_err;
    const uint32_t rdata = top->win_rdata;
    const bool table_error = top->cfg_table_error;
    const bool table_valid = top->cfg_table_valid;

    rising_edge();
    check_assertions(tb::epoch_place(in_reset, epoch_cycle) + ", simulation time " + std::to_string(context->time()));

    if (in_reset) {
      // the first two reset cycles still show the registers of the traffic before it, because the stage
      // enters reset one cycle after rst_n falls
      if (++reset_cycles > 2 && out_valid) {
        fail("out.valid high during reset");
      }
      if (reset_cycles > 1 && ack) {
        fail("window ack during reset");
      }
      return;
    }

    // stream bookkeeping
    if (mark_now) {
      take_mark();
    }
    ++fed_pairs;
    if (out_valid) {
      if (first_out_cycle < 0) {
        first_out_cycle = static_cast<int64_t>(epoch_cycle);
        if (epoch_cycle == 0) {
          fail("out.valid high in cycle 0 after reset");
        }
      }
      const uint64_t pair = out.size() / 2;
      out.push_back(unpack_iq(static_cast<uint32_t>(out_data)));
      out.push_back(unpack_iq(static_cast<uint32_t>(out_data >> 32)));
      if (out_mark) {
        out_marks.push_back(pair);
        if (marks_in_flight > 0) {
          --marks_in_flight;
        }
        status_stable_from = epoch_cycle + 4;
      }
    } else if (first_out_cycle >= 0) {
      fail("out.valid dropped at epoch cycle " + std::to_string(epoch_cycle) + " with a continuous input");
      first_out_cycle = -2;
    } else if (epoch_cycle > static_cast<uint64_t>(kLatencyLimit) && first_out_cycle == -1) {
      fail("no output within " + std::to_string(kLatencyLimit) + " cycles");
      first_out_cycle = -2;
    }
    if (out_mark && !out_valid) {
      fail("out.mark without out.valid");
    }
    if (clip) {
      ++clip_pulses;
    }

    // status outputs outside the commit window
    if (!commit_window_open() && epoch_cycle >= status_stable_from) {
      if (table_valid != expect_table_valid) {
        fail_once(status_failed, "table_valid " + std::to_string(table_valid) + ", expected " +
                                     std::to_string(expect_table_valid) + " at epoch cycle " +
                                     std::to_string(epoch_cycle));
      }
      // after a refused table the error may be a level or a single pulse
      if (table_error && !expect_table_error) {
        fail_once(status_failed, "table_error high without a refused table at epoch cycle " +
                                     std::to_string(epoch_cycle));
      }
    }
    if (table_error) {
      table_error_seen = true;
    }

    sample_window(ack, err, rdata);
    ++epoch_cycle;
  }

  void run(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) {
      step();
    }
  }

  // window accesses, run in the background of the stream
  void queue_write(int tap, const Iq& value, int gap = 1) {
    window_queue.push_back(WindowOp{true, static_cast<uint32_t>(tap), pack_iq(value), gap});
  }

  void queue_read(int tap, int gap = 1) {
    window_queue.push_back(WindowOp{false, static_cast<uint32_t>(tap), 0, gap});
  }

  void queue_table(const PulseTable& table, bool shuffle, int max_gap = 1) {
    std::vector<int> order(kTaps);
    for (int t = 0; t < kTaps; ++t) {
      order[t] = t;
    }
    if (shuffle) {
      std::shuffle(order.begin(), order.end(), rng);
    }
    std::uniform_int_distribution<int> gap(1, max_gap);
    for (int t : order) {
      queue_write(t, table[t], gap(rng));
    }
  }

  bool window_idle() const { return !window_busy && !window_setup && window_queue.empty(); }

  void wait_window() {
    while (!window_idle()) {
      step();
    }
  }

  void drive_window() {
    // the setup cycle takes the last cycle of the gap, so a request rises when it did without one
    if (!window_busy && !window_setup && window_gap <= 1 && !window_queue.empty() && !in_reset) {
      if (pending_mark >= 0 && static_cast<int64_t>(fed_pairs) + kMarkMargin + 1 >= pending_mark) {
        // held back so that the marker is not raced, as the register file does
      } else {
        current_op = window_queue.front();
        window_queue.pop_front();
        window_setup = true;
        window_cycles = 0;
      }
    }
    // address, data and direction lead the request by one cycle, as the register file drives them
    const bool window_driven = window_busy || window_setup;
    top->win_req = window_busy;
    top->win_write = window_driven && current_op.write;
    top->win_addr = window_driven ? current_op.addr : 0;
    top->win_wdata = window_driven ? current_op.data : 0;
  }

  void sample_window(bool ack, bool err, uint32_t rdata) {
    if (window_gap > 0) {
      --window_gap;
    }
    if (!window_busy) {
      if (ack) {
        fail("window ack without a request at epoch cycle " + std::to_string(epoch_cycle));
      }
      if (window_setup) {
        window_setup = false;
        window_busy = true;
      }
      return;
    }
    ++window_cycles;
    if (!ack) {
      if (window_cycles == kWindowAckLimit + 1) {
        fail(std::string(current_op.write ? "write" : "read") + " of tap " + std::to_string(current_op.addr) +
             " not acknowledged within " + std::to_string(kWindowAckLimit) + " cycles");
      }
      if (window_cycles > 4 * kWindowAckLimit) {
        throw Abort("window access never acknowledged");
      }
      return;
    }
    max_ack_cycles = std::max(max_ack_cycles, window_cycles);
    if (!current_op.write) {
      max_read_cycles = std::max(max_read_cycles, window_cycles);
    }
    if (err) {
      fail("window err on tap " + std::to_string(current_op.addr));
    }
    const int tap = static_cast<int>(current_op.addr);
    if (current_op.write) {
      shadow[tap] = unpack_iq(current_op.data);
      shadow_known[tap] = true;
      written[tap] = true;
    } else {
      ++reads_checked;
      if (shadow_known[tap] && unpack_iq(rdata) != shadow[tap]) {
        fail("read of tap " + std::to_string(tap) + " gave " + text(unpack_iq(rdata)) + ", expected " +
             text(shadow[tap]));
      }
      if (!shadow_known[tap]) {
        --reads_checked;
      }
    }
    window_busy = false;
    window_gap = current_op.gap;
    last_ack_cycle = static_cast<int64_t>(epoch_cycle);
  }

  // schedules the commit marker and returns its pair
  uint64_t commit(int lead = 16) {
    if (pending_mark >= 0) {
      throw Abort("second marker scheduled before the first entered");
    }
    pending_mark = static_cast<int64_t>(fed_pairs) + lead;
    return static_cast<uint64_t>(pending_mark);
  }

  // runs until the last marker has left the stage
  void settle_commit() {
    uint64_t guard = 0;
    while (commit_window_open()) {
      step();
      if (++guard > 4000) {
        throw Abort("marker never left the stage");
      }
    }
    run(4);
  }

  void take_mark() {
    if (window_busy || window_setup || static_cast<int64_t>(epoch_cycle) - last_ack_cycle < kMarkMargin) {
      throw Abort("marker raced a window access");
    }
    const uint64_t pair = fed_pairs;
    hmp::CfrEvent event;
    event.sample_index = 2 * pair;
    event.config.enable = drive_enable;
    event.config.thresh = drive_thresh;
    const int count = static_cast<int>(std::count(written.begin(), written.end(), true));
    event.table_flip = count == kTaps;
    if (event.table_flip) {
      event.table = shadow;
      // the shadow now holds the previous table
      const PulseTable previous = active;
      const bool previous_known = active_known;
      active = shadow;
      active_known = true;
      shadow = previous;
      shadow_known.fill(previous_known);
      expect_table_valid = true;
    }
    settle_table_error();
    expect_table_error = count > 0 && count < kTaps;
    table_error_seen = false;
    written.fill(false);
    events.push_back(event);
    in_marks.push_back(pair);
    pending_mark = -1;
    ++marks_in_flight;
  }

  // a refused table must have raised table_error before the next marker
  void settle_table_error() {
    if (!events.empty() && expect_table_error && !table_error_seen) {
      fail("table_error never asserted after the partly written table at marker sample " +
           std::to_string(events.back().sample_index));
    }
  }

  // feeds background until every placed sample has been fed and the stage drained
  void drain() {
    const uint64_t target = (stream.size() + 1) / 2 + kDrainPairs;
    while (fed_pairs < target) {
      step();
    }
  }

  // bit-exact comparison of the epoch against the model
  hmp::CfrResult check(bool count_clips = true) {
    settle_table_error();
    table_error_seen = true;
    const std::vector<Iq> input(stream.begin(), stream.begin() + static_cast<int64_t>(2 * fed_pairs));
    hmp::CfrResult model = hmp::run_cfr_stage(params, input, events);
    if (model.out.size() != input.size()) {
      fail("model returned " + std::to_string(model.out.size()) + " samples for " +
           std::to_string(input.size()));
      return model;
    }
    if (out.size() + 2 * kLatencyLimit < input.size()) {
      fail("only " + std::to_string(out.size()) + " output samples for " + std::to_string(input.size()) +
           " input samples");
    }
    std::vector<uint64_t> mismatches;
    for (uint64_t n = 0; n < out.size() && n < model.out.size(); ++n) {
      if (out[n] != model.out[n]) {
        mismatches.push_back(n);
      }
    }
    if (!mismatches.empty()) {
      fail(std::to_string(mismatches.size()) + " output samples differ from the model, first at sample " +
           std::to_string(mismatches.front()) + ": expected " + text(model.out[mismatches.front()]) + ", seen " +
           text(out[mismatches.front()]));
      write_case(input, model, mismatches);
    }
    const uint64_t emerged = out.size() / 2;
    const std::vector<uint64_t> expected_marks = tb::pairs_out(in_marks, emerged);
    if (expected_marks != out_marks) {
      fail("out.mark on " + std::to_string(out_marks.size()) + " pairs, expected on " +
           std::to_string(expected_marks.size()) + " (the marked input pairs)");
    }
    if (count_clips && clip_pulses != model.clips) {
      fail("cfg.clip pulsed " + std::to_string(clip_pulses) + " times, model hard-clips " +
           std::to_string(model.clips));
    }
    return model;
  }

  void write_case(const std::vector<Iq>& input, const hmp::CfrResult& model,
                  const std::vector<uint64_t>& mismatches) {
    std::ofstream file(cases_path, std::ios::app);
    if (!file) {
      return;
    }
    const uint64_t first = mismatches.front();
    file << "case " << name_ << " (NUM_CPG " << kNumCpg << ", seed " << seed_ << ")\n";
    file << "  rerun: tb_cfr_stage --test " << name_ << "\n";
    for (const auto& event : events) {
      file << "  marker at sample " << event.sample_index << ": enable " << event.config.enable << ", thresh "
           << event.config.thresh << ", table " << (event.table_flip ? "flips" : "kept") << "\n";
      if (event.table_flip && event.sample_index + 2 * 127 + 256 >= first && event.sample_index <= first) {
        file << "    new table taps (I Q):";
        for (int t = 0; t < kTaps; ++t) {
          file << (t % 8 == 0 ? "\n     " : " ") << event.table[t].i << " " << event.table[t].q;
        }
        file << "\n";
      }
    }
    file << "  background: uniform noise within +-" << noise_amplitude << " on I and Q\n";
    const uint64_t low = first > 140 ? first - 140 : 0;
    const uint64_t high = std::min<uint64_t>(first + 140, input.size());
    file << "  samples near the first mismatch with power above (thresh/2)^2:\n";
    for (uint64_t n = low; n < high; ++n) {
      const Iq& x = input[n];
      const uint32_t thresh = thresh_at(n);
      if (power(x) > int64_t{thresh / 2} * (thresh / 2)) {
        file << "    x[" << n << "] = " << text(x) << "\n";
      }
    }
    for (uint64_t sample : model.peaks) {
      if (sample + 127 >= low && sample <= high) {
        file << "  model: peak at sample " << sample << " allocated\n";
      }
    }
    for (uint64_t sample : model.clipped) {
      if (sample + 127 >= low && sample <= high) {
        file << "  model: peak at sample " << sample << " hard-clipped\n";
      }
    }
    int shown = 0;
    for (uint64_t n : mismatches) {
      if (++shown > 8) {
        break;
      }
      file << "  out[" << n << "]: expected " << text(model.out[n]) << ", seen " << text(out[n]) << "\n";
    }
    file << "  " << mismatches.size() << " samples differ in all\n\n";
  }

  uint32_t thresh_at(uint64_t sample) const {
    uint32_t thresh = 0xFFFF;
    for (const auto& event : events) {
      if (event.sample_index <= sample) {
        thresh = event.config.enable ? event.config.thresh : 0xFFFF;
      }
    }
    return thresh;
  }

  // loads a table and commits it with the given configuration
  uint64_t load(const PulseTable& table, bool enable, uint32_t thresh) {
    queue_table(table, false);
    wait_window();
    set_config(enable, thresh);
    const uint64_t mark = commit();
    settle_commit();
    return mark;
  }

  std::string name_;
  uint64_t seed_;
  // The background noise has its own generator. It is drawn as the stream is fed, so on the test
  // generator it would make every later draw depend on how long the design holds a window access.
  std::mt19937_64 noise_rng;
  hmp::Params params;

  bool in_reset = false;
  bool releasing = false;
  int reset_cycles = 0;
  uint64_t test_cycles = 0;
  uint64_t epoch_cycle = 0;
  int32_t noise_amplitude = 2000;

  std::vector<Iq> stream;
  uint64_t fed_pairs = 0;
  std::vector<Iq> out;
  std::vector<uint64_t> in_marks;
  std::vector<uint64_t> out_marks;
  std::vector<hmp::CfrEvent> events;
  uint64_t clip_pulses = 0;
  int64_t first_out_cycle = -1;
  int64_t pending_mark = -1;
  int marks_in_flight = 0;

  bool drive_enable = false;
  uint32_t drive_thresh = 0xFFFF;

  std::deque<WindowOp> window_queue;
  WindowOp current_op;
  bool window_busy = false;
  bool window_setup = false;
  int window_gap = 0;
  int window_cycles = 0;
  int max_ack_cycles = 0;
  int max_read_cycles = 0;
  int64_t last_ack_cycle = -1000;
  uint64_t reads_checked = 0;

  PulseTable shadow{};
  std::array<bool, kTaps> shadow_known{};
  std::array<bool, kTaps> written{};
  PulseTable active{};
  bool active_known = false;
  bool expect_table_valid = false;
  bool expect_table_error = false;
  uint64_t status_stable_from = 0;
  bool status_failed = false;
  bool table_error_seen = false;
};

bool has(const std::vector<uint64_t>& list, uint64_t value) {
  return std::find(list.begin(), list.end(), value) != list.end();
}

int generator_of(const hmp::CfrResult& model, uint64_t sample) {
  for (size_t k = 0; k < model.peaks.size() && k < model.generator.size(); ++k) {
    if (model.peaks[k] == sample) {
      return model.generator[k];
    }
  }
  return -1;
}

constexpr uint32_t kThresh = 9000;

// tests

void test_reset_state(Bench& bench) {
  bench.reset(3);
  bench.run(300);
  bench.drain();
  bench.check();
  expect_stimulus(bench, bench.events.empty(), "a stream without markers");
}

void test_apb_first_cycle(Bench& bench) {
  bench.reset(2);
  // the request is raised in cycle 0
  bench.queue_write(17, Iq{1234, -4321}, 1);
  bench.queue_read(17, 1);
  bench.wait_window();
  expect_stimulus(bench, bench.reads_checked == 1, "a checked read");
  bench.drain();
  bench.check();
}

void lane_peaks(Bench& bench, int lane) {
  bench.reset(2);
  const uint64_t mark = bench.load(smooth_table(30000.0, 0.0), true, kThresh);
  const uint64_t base = 2 * (bench.fed_pairs + 20);
  const std::array<double, 6> magnitude = {9500.0, 14000.0, 21000.0, 30000.0, 46000.0, 12000.0};
  std::vector<uint64_t> placed;
  for (int k = 0; k < 6; ++k) {
    const uint64_t sample = base + 2 * 300 * k + lane;
    const Iq peak = k == 4 ? Iq{-32767, -32767} : polar(magnitude[k], 0.7 + 1.1 * k);
    bench.place(sample, peak);
    placed.push_back(sample);
  }
  bench.drain();
  const auto model = bench.check();
  for (uint64_t sample : placed) {
    expect_stimulus(bench, has(model.peaks, sample), "an allocated peak at sample " + std::to_string(sample));
  }
  expect_stimulus(bench, mark > 0, "a marker");
}

void test_peak_lane0(Bench& bench) { lane_peaks(bench, 0); }

void test_peak_lane1(Bench& bench) { lane_peaks(bench, 1); }

void test_peaks_consecutive(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(28000.0, 0.4), true, kThresh);
  uint64_t pair = bench.fed_pairs + 20;
  std::vector<uint64_t> placed;
  // lane patterns across consecutive clocks: 00, 11 and 01
  const std::array<std::array<int, 2>, 3> patterns = {{{0, 0}, {1, 1}, {0, 1}}};
  for (const auto& pattern : patterns) {
    for (int k = 0; k < 2; ++k) {
      const uint64_t sample = 2 * (pair + k) + pattern[k];
      bench.place(sample, polar(15000.0 + 3000.0 * k, 1.3 * k + 0.2));
      placed.push_back(sample);
    }
    pair += 200;
  }
  // a run as long as the generator count, lane 0 in every clock
  for (int k = 0; k < kNumCpg; ++k) {
    const uint64_t sample = 2 * (pair + k);
    bench.place(sample, polar(12000.0 + 1500.0 * k, 0.5 * k));
    placed.push_back(sample);
  }
  bench.drain();
  const auto model = bench.check();
  for (uint64_t sample : placed) {
    expect_stimulus(bench, has(model.peaks, sample), "an allocated peak at sample " + std::to_string(sample));
  }
}

void test_clip_overflow(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(30000.0, 1.0), true, kThresh);
  const uint64_t pair = bench.fed_pairs + 20;
  const int extra = 3;
  for (int k = 0; k < kNumCpg + extra; ++k) {
    // lane 0 for the first half and lane 1 after, so no two peaks are adjacent
    bench.place(2 * (pair + k) + (2 * k >= kNumCpg + extra ? 1 : 0), polar(16000.0 + 700.0 * k, 0.9 * k));
  }
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, model.clips == static_cast<uint64_t>(extra), std::to_string(extra) + " hard clips");
}

void test_reallocate(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(30000.0, -0.6), true, kThresh);
  const uint64_t pair = bench.fed_pairs + 20;
  for (int k = 0; k < kNumCpg; ++k) {
    bench.place(2 * (pair + k), polar(14000.0 + 500.0 * k, 0.3 * k));
  }
  // 128 pairs after generator 0 took its peak it is retiring, so this one is clipped
  bench.place(2 * (pair + 128), polar(17000.0, 2.0));
  // exactly 129 pairs after, generators 0 and then 1 are free again
  bench.place(2 * (pair + 129) + 1, polar(18000.0, -2.0));
  bench.place(2 * (pair + 130) + 1, polar(19000.0, 0.1));
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, has(model.clipped, 2 * (pair + 128)), "a clip 128 pairs after the first peak");
  expect_stimulus(bench, generator_of(model, 2 * (pair + 129) + 1) == 0,
                  "generator 0 reused 129 pairs after its peak");
  expect_stimulus(bench, generator_of(model, 2 * (pair + 130) + 1) == 1,
                  "generator 1 reused 129 pairs after its peak");
}

void test_tie_rule(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(25000.0, 0.0), true, kThresh);
  uint64_t pair = bench.fed_pairs + 20;
  // equal power on both lanes of one pair
  bench.place(2 * pair, Iq{12000, 16000});
  bench.place(2 * pair + 1, Iq{16000, -12000});
  pair += 200;
  // equal power across the clock boundary
  bench.place(2 * pair + 1, Iq{-20000, 0});
  bench.place(2 * pair + 2, Iq{0, 20000});
  pair += 200;
  // three equal samples
  bench.place(2 * pair, Iq{15000, 20000});
  bench.place(2 * pair + 1, Iq{20000, 15000});
  bench.place(2 * pair + 2, Iq{-15000, -20000});
  pair += 200;
  // a rise onto a plateau that then falls by one unit of power
  bench.place(2 * pair, Iq{13000, 0});
  bench.place(2 * pair + 1, Iq{13001, 0});
  bench.place(2 * pair + 2, Iq{13001, 0});
  bench.place(2 * pair + 3, Iq{13000, 1});
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, has(model.peaks, 2 * (pair - 600) + 1), "the later of two equal samples as the peak");
  expect_stimulus(bench, !has(model.peaks, 2 * (pair - 600)), "no peak on the earlier of two equal samples");
}

void test_commit_in_flight(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(30000.0, 0.3), true, 12000);

  // new table and threshold committed while pulses on the old table run
  bench.queue_table(smooth_table(20000.0, 2.2), true);
  bench.wait_window();
  bench.set_config(true, 8000);
  const uint64_t mark = bench.commit(40);
  const uint64_t n_c = 2 * mark;
  // old-threshold peaks just before the marker, pulses crossing it
  bench.place(n_c - 61, polar(15000.0, 0.5));
  bench.place(n_c - 20, polar(13000.0, 1.5));
  bench.place(n_c - 3, polar(12500.0, -0.5));
  // below the old threshold and above the new one, one sample before the marker
  bench.place(n_c - 1, polar(10000.0, 2.5));
  // at the marked sample and just after, on the new threshold and table
  bench.place(n_c, polar(0.0, 0.0));
  bench.place(n_c + 2, polar(9800.0, 0.1));
  bench.place(n_c + 30, polar(11000.0, -2.8));
  bench.place(n_c + 151, polar(16000.0, 1.0));
  bench.settle_commit();

  // the shadow changes after the marker have no effect until the next one
  bench.set_config(false, 100);
  bench.place(2 * (bench.fed_pairs + 10), polar(14000.0, 0.0));
  bench.run(300);

  // disable at a marker with pulses in flight
  bench.set_config(false, 8000);
  const uint64_t mark_off = bench.commit(30);
  bench.place(2 * mark_off - 40, polar(20000.0, 0.7));
  bench.place(2 * mark_off + 6, polar(20000.0, 0.7));
  bench.settle_commit();
  bench.drain();
  const auto model = bench.check();
  auto qualified = [&model](uint64_t sample) { return has(model.peaks, sample) || has(model.clipped, sample); };
  expect_stimulus(bench, qualified(n_c - 20), "an old-threshold peak before the marker");
  expect_stimulus(bench, !qualified(n_c - 1), "no peak below the old threshold before the marker");
  expect_stimulus(bench, qualified(n_c + 2), "a new-threshold peak after the marker");
  expect_stimulus(bench, qualified(2 * mark_off - 40), "a peak before the disabling marker");
  expect_stimulus(bench, !qualified(2 * mark_off + 6), "no peak after the disabling marker");
}

void test_apb_race(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(30000.0, 0.0), true, kThresh);
  const uint64_t spacing = 129 / kNumCpg + 1;
  uint64_t next = bench.fed_pairs + 4;
  std::mt19937_64 table_rng(bench.seed_ + 100);
  const PulseTable next_table = random_table(table_rng);
  // every tap first gets a decoy, then its value, so a lost or repeated write shows
  for (int t = 0; t < kTaps; ++t) {
    bench.queue_write(t, Iq{-t, t}, 1);
  }
  bench.queue_table(next_table, true, 3);
  // peaks keep every generator busy while the table is written
  while (!bench.window_idle()) {
    while (next < bench.fed_pairs + 64) {
      bench.place(2 * next + (next % 2), polar(13000.0 + 37.0 * static_cast<double>(next % 200), 0.01 * next));
      next += spacing;
    }
    bench.step();
  }
  bench.set_config(true, kThresh);
  const uint64_t mark = bench.commit();
  for (uint64_t pair = std::max(next, mark + 4); pair < mark + 2000; pair += spacing) {
    bench.place(2 * pair + (pair % 2), polar(12000.0 + 53.0 * static_cast<double>(pair % 150), -0.02 * pair));
  }
  bench.settle_commit();
  bench.drain();
  const auto model = bench.check();
  std::vector<bool> used(kNumCpg, false);
  for (size_t k = 0; k < model.peaks.size() && k < model.generator.size(); ++k) {
    if (model.peaks[k] >= 2 * mark && model.generator[k] >= 0 && model.generator[k] < kNumCpg) {
      used[model.generator[k]] = true;
    }
  }
  expect_stimulus(bench, std::all_of(used.begin(), used.end(), [](bool value) { return value; }),
                  "new-table pulses on every generator");
  bench.note = "longest window access " + std::to_string(bench.max_ack_cycles) + " cycles";
}

void test_partial_table(Bench& bench) {
  bench.reset(2);
  const PulseTable first = smooth_table(30000.0, 0.8);
  bench.load(first, true, kThresh);
  bench.place(2 * (bench.fed_pairs + 20), polar(15000.0, 0.0));
  bench.run(200);

  // every tap but one, so the table stays as it was
  std::mt19937_64 table_rng(bench.seed_ + 7);
  const PulseTable second = random_table(table_rng);
  for (int t = 0; t < kTaps; ++t) {
    if (t != 200) {
      bench.queue_write(t, second[t], 1);
    }
  }
  bench.wait_window();
  const uint64_t mark = bench.commit();
  bench.place(2 * mark + 8, polar(16000.0, 1.0));
  bench.settle_commit();
  bench.run(300);

  // a commit without writes clears the error and keeps the table
  const uint64_t quiet = bench.commit();
  bench.place(2 * quiet + 10, polar(17000.0, -1.0));
  bench.settle_commit();
  bench.run(300);

  // the missing tap alone is not enough, tracking started again
  bench.queue_write(200, second[200], 1);
  bench.wait_window();
  const uint64_t single = bench.commit();
  bench.place(2 * single + 12, polar(18000.0, 2.0));
  bench.settle_commit();
  bench.run(300);

  // a whole table flips
  bench.queue_table(second, true);
  bench.wait_window();
  const uint64_t full = bench.commit();
  bench.place(2 * full + 14, polar(19000.0, -2.0));
  bench.settle_commit();
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, bench.events.size() == 5, "five markers");
  expect_stimulus(bench, bench.events.size() == 5 && !bench.events[1].table_flip && bench.events[4].table_flip,
                  "a refused and an accepted table");
  expect_stimulus(bench, has(model.peaks, 2 * mark + 8), "a peak on the kept table");
}

void test_shadow_read(Bench& bench) {
  bench.reset(2);
  const PulseTable first = smooth_table(26000.0, 0.0);
  // written values read back before any commit
  bench.queue_table(first, true, 2);
  for (int t = 0; t < kTaps; t += 7) {
    bench.queue_read(t, 1);
  }
  bench.wait_window();
  bench.set_config(true, kThresh);
  bench.commit();
  bench.settle_commit();

  std::mt19937_64 table_rng(bench.seed_ + 3);
  const PulseTable second = random_table(table_rng);
  bench.queue_table(second, false);
  bench.wait_window();
  bench.commit();
  bench.place(2 * (bench.fed_pairs + 30), polar(15000.0, 0.2));
  bench.settle_commit();

  // after the second flip the shadow holds the first table, read under traffic
  for (uint64_t pair = bench.fed_pairs + 4; pair < bench.fed_pairs + 3000; pair += 50) {
    bench.place(2 * pair + 1, polar(12000.0, 0.05 * pair));
  }
  std::vector<int> order(kTaps);
  for (int t = 0; t < kTaps; ++t) {
    order[t] = t;
  }
  std::shuffle(order.begin(), order.end(), bench.rng);
  for (int t : order) {
    bench.queue_read(t, 1);
  }
  // a partial overwrite reads back at once
  bench.queue_write(99, Iq{-32768, 32767}, 1);
  bench.queue_read(99, 1);
  bench.queue_read(98, 1);
  bench.wait_window();
  bench.drain();
  bench.check();
  expect_stimulus(bench, bench.reads_checked >= static_cast<uint64_t>(kTaps + 2), "checked reads of every tap");
}

// A read waits longest when every generator has just started, one clock apart, so each round starts
// them in consecutive pairs and raises the read one clock later than the round before.
void test_busy_read(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(30000.0, 0.0), true, kThresh);
  const int tap = kTaps / 2;
  bench.queue_write(tap, Iq{1234, -4321}, 1);
  bench.wait_window();

  for (uint64_t offset = 0; offset < 48; ++offset) {
    const uint64_t first = bench.fed_pairs + 64;
    for (int k = 0; k < kNumCpg; ++k) {
      bench.place(2 * (first + k), polar(13000.0, 0.1 * k));
    }
    while (bench.fed_pairs < first + offset) {
      bench.step();
    }
    bench.queue_read(tap, 1);
    bench.wait_window();
    bench.run(300);
  }
  bench.drain();
  bench.check();
  expect_stimulus(bench, bench.max_read_cycles >= 120, "a read that found every generator busy");
  bench.note = "longest window read " + std::to_string(bench.max_read_cycles) + " cycles";
}

void test_reset_mid_traffic(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_table(30000.0, 0.0), true, kThresh);
  for (uint64_t pair = bench.fed_pairs + 5; pair < bench.fed_pairs + 400; pair += 37) {
    bench.place(2 * pair, polar(16000.0, 0.1 * pair));
  }
  bench.queue_table(smooth_table(20000.0, 1.0), false);
  bench.run(250);
  // outputs so far are checked, the peaks in flight are dropped by the reset
  bench.check(false);
  bench.reset(3);

  // an access in the first cycle after reset, and a single tap is a partly written table
  bench.queue_write(3, Iq{-777, 555}, 1);
  bench.queue_read(3, 1);

  // the table is not valid after reset, so even an enabled stage passes peaks through
  for (uint64_t pair = 5; pair < 400; pair += 41) {
    bench.place(2 * pair + 1, polar(20000.0, 0.2 * pair));
  }
  bench.set_config(true, kThresh);
  bench.commit(200);
  bench.settle_commit();
  bench.run(100);
  const uint64_t mark = bench.load(smooth_table(22000.0, -1.0), true, kThresh);
  bench.place(2 * (mark + 400), polar(18000.0, 0.0));
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, has(model.peaks, 2 * (mark + 400)), "a peak after the table is loaded again");
  expect_stimulus(bench, model.peaks.size() == 1, "no peaks before the table is loaded again");
}

void test_random(Bench& bench) {
  bench.reset(1 + static_cast<int>(bench.rng() % 4));
  std::mt19937_64& rng = bench.rng;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  bench.noise_amplitude = 6000;
  bench.load(random_table(rng), true, 7000 + static_cast<uint32_t>(rng() % 6000));
  for (int round = 0; round < 10; ++round) {
    // bursts of random peaks at random densities
    const uint64_t start = bench.fed_pairs + 2;
    const uint64_t length = 300 + rng() % 900;
    const double density = 0.02 + 0.3 * unit(rng);
    for (uint64_t pair = start; pair < start + length; ++pair) {
      if (unit(rng) < density) {
        bench.place(2 * pair + (rng() % 2), polar(6000.0 + 40000.0 * unit(rng), 6.3 * unit(rng)));
      }
    }
    // table traffic: whole, partial or none, with reads mixed in
    const int kind = static_cast<int>(rng() % 3);
    if (kind == 0) {
      bench.queue_table(random_table(rng), true, 1 + static_cast<int>(rng() % 4));
    } else if (kind == 1) {
      const PulseTable table = random_table(rng);
      for (int t = 0; t < kTaps; ++t) {
        if (unit(rng) < 0.5) {
          bench.queue_write(t, table[t], 1 + static_cast<int>(rng() % 3));
        }
      }
    }
    for (int k = 0; k < 20; ++k) {
      bench.queue_read(static_cast<int>(rng() % kTaps), 1 + static_cast<int>(rng() % 5));
    }
    bench.run(length / 2);
    bench.wait_window();
    bench.set_config(unit(rng) < 0.85, 5000 + static_cast<uint32_t>(rng() % 20000));
    bench.commit(8 + static_cast<int>(rng() % 40));
    bench.settle_commit();
  }
  bench.noise_amplitude = 2000;
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, model.clips > 0 && model.peaks.size() > 100, "peaks and hard clips");
}

// full-scale peaks over a low threshold give an excess beyond the 10-bit amplitude, which saturates
void test_amplitude_saturation(Bench& bench) {
  bench.reset(2);
  bench.noise_amplitude = 8;
  bench.load(smooth_table(30000.0, 0.2), true, 16);
  const uint64_t pair = bench.fed_pairs + 20;
  const std::array<Iq, 4> peaks = {Iq{32767, 0}, Iq{-32767, 5}, Iq{3, 32767}, Iq{-4, -32767}};
  std::vector<uint64_t> placed;
  for (size_t k = 0; k < peaks.size(); ++k) {
    const uint64_t sample = 2 * (pair + 300 * k) + (k % 2);
    bench.place(sample, peaks[k]);
    placed.push_back(sample);
  }
  bench.drain();
  const auto model = bench.check();
  for (uint64_t sample : placed) {
    expect_stimulus(bench, has(model.peaks, sample), "an allocated peak at sample " + std::to_string(sample));
  }
  bench.noise_amplitude = 2000;
}

const tb::Test<Bench> kTests[] = {
    {"reset_state", test_reset_state, 1, false},
    {"apb_first_cycle", test_apb_first_cycle, 2, false},
    {"peak_lane0", test_peak_lane0, 3, false},
    {"peak_lane1", test_peak_lane1, 4, false},
    {"peaks_consecutive", test_peaks_consecutive, 5, false},
    {"clip_overflow", test_clip_overflow, 6, false},
    {"reallocate", test_reallocate, 7, false},
    {"tie_rule", test_tie_rule, 8, false},
    {"commit_in_flight", test_commit_in_flight, 9, false},
    {"apb_race", test_apb_race, 10, false},
    {"partial_table", test_partial_table, 11, false},
    {"shadow_read", test_shadow_read, 12, false},
    {"reset_mid_traffic", test_reset_mid_traffic, 13, false},
    {"busy_read", test_busy_read, 17, false},
    {"random_init", test_random, 14, true},
    {"random_traffic", test_random, 15, true},
    {"amplitude_saturation", test_amplitude_saturation, 16, false},
};

}  // namespace

int main(int argc, char** argv) {
  return tb::run_tests(argc, argv, kTests, cases_path, "NUM_CPG " + std::to_string(kNumCpg));
}
