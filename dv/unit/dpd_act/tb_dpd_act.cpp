#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_dpd_act.h"
#include "hmp_model.h"
#include "../common/tb_common.h"
#include "../common/tb_coverage.h"
#include "verilated.h"

#ifndef HMP_MEM_DEPTH
#define HMP_MEM_DEPTH 4
#endif
#ifndef HMP_LUT_ENTRIES
#define HMP_LUT_ENTRIES 32
#endif

namespace {

using hmp::Iq;
using hmp::LutBank;

constexpr int kDepth = HMP_MEM_DEPTH;
constexpr int kEntries = HMP_LUT_ENTRIES;
constexpr int kBranches = 2 * kDepth;
constexpr int kBranchStride = 64;
constexpr int kWindowAckLimit = 2;
constexpr int kSwapAckLimit = 64;
constexpr int kLatencyLimit = 64;
constexpr int kDrainPairs = 96;
constexpr uint64_t kWatchdogCycles = 400000;

std::string cases_path = "build/unit/cases/dpd_act.txt";

using tb::Abort;
using tb::expect_stimulus;
using tb::pack_iq;
using tb::polar;
using tb::text;
using tb::unpack_iq;

hmp::Params make_params() {
  hmp::Params params;
  params.mem_depth = kDepth;
  params.lut_entries = kEntries;
  return params;
}

LutBank empty_bank() {
  return LutBank(kBranches, std::vector<Iq>(kEntries, Iq{}));
}

// a smooth compressing diagonal and small memory terms, entries of a plausible inverse
LutBank smooth_bank(double expansion, double rotation, double memory) {
  LutBank bank = empty_bank();
  for (int b = 0; b < kBranches; ++b) {
    for (int e = 0; e < kEntries; ++e) {
      const double r = static_cast<double>(e) / kEntries;
      double gain = 0.0;
      if (b == 0) {
        gain = 1.0 + expansion * r * r;
      } else if (b < kDepth) {
        gain = memory * (1.0 - r) / b;
      } else {
        gain = memory * r * r / (b - kDepth + 1);
      }
      bank[b][e] = polar(hmp::kLutUnity * gain, rotation * r * (b + 1));
    }
  }
  return bank;
}

LutBank random_bank(std::mt19937_64& rng, int32_t limit) {
  std::uniform_int_distribution<int32_t> entry(-limit - 1, limit);
  LutBank bank = empty_bank();
  for (auto& branch : bank) {
    for (auto& value : branch) {
      value = Iq{entry(rng), entry(rng)};
    }
  }
  return bank;
}

struct WindowOp {
  uint32_t addr = 0;
  uint32_t data = 0;
  int gap = 1;
};

// a direct control change whose pair is found from the output
struct PendingSwitch {
  hmp::ActEvent event;
  uint64_t change_cycle = 0;
};

class Bench : public tb::BenchBase<Vtb_dpd_act> {
 public:
  Bench(const std::string& name, uint64_t seed, bool random_init)
      : BenchBase(seed, random_init), name_(name), seed_(seed), params(make_params()) {}

  // stimulus stream, uniform within a disc of the given radius
  void ensure(uint64_t samples) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    while (stream.size() < samples) {
      if (full_scale) {
        std::uniform_int_distribution<int32_t> word(-32767, 32767);
        stream.push_back(Iq{word(rng), word(rng)});
      } else {
        stream.push_back(polar(amplitude * std::sqrt(unit(rng)), 6.283185307179586 * unit(rng)));
      }
    }
  }

  void place(uint64_t sample, const Iq& value) {
    if (sample < 2 * fed_pairs) {
      throw Abort("stimulus placed in the past");
    }
    ensure(sample + 1);
    stream[sample] = value;
  }

  void reset(int cycles) {
    in_reset = true;
    reset_cycles = 0;
    window_busy = false;
    window_queue.clear();
    swap_state = 0;
    drive_enable = false;
    for (int k = 0; k < cycles; ++k) {
      step();
    }
    // the unit's own reset leaves lag rst_n by a cycle, so the inputs stay idle for one more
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
    z_out.clear();
    v_out.clear();
    out_cycle.clear();
    sat_bits.clear();
    in_marks.clear();
    out_marks.clear();
    mark_out_cycles.clear();
    commit_done_cycles.clear();
    swap_mark_pairs.clear();
    events.clear();
    pending.clear();
    saturated_pulses = 0;
    first_out_cycle = -1;
    first_ref_cycle = -1;
    pending_mark = -1;
    marks_in_flight = 0;
    shadow = empty_bank();
    written.assign(kBranches, std::vector<bool>(kEntries, false));
    unwritten = kBranches * kEntries;
    expect_stale = true;
    stale_stable_from = 0;
    expect_active_valid = false;
    active_valid_stable_from = 0;
    drive_enable = false;
    swap_state = 0;
    feed = true;
    idle_cycles = 0;
  }

  bool commit_window_open() const { return pending_mark >= 0 || marks_in_flight > 0; }

  void set_gain(int32_t gain) {
    if (commit_window_open()) {
      throw Abort("gain changed while a marker is in flight");
    }
    drive_gain = gain;
  }

  void set_enable(bool enable) {
    if (enable == drive_enable) {
      return;
    }
    if (enable && !expect_active_valid) {
      throw Abort("enable set without a valid active bank");
    }
    drive_enable = enable;
    // a change undone in the same cycle never reaches the unit
    if (!pending.empty() && pending.back().event.kind == hmp::ActEvent::kEnable &&
        pending.back().change_cycle == epoch_cycle) {
      pending.pop_back();
      return;
    }
    PendingSwitch change;
    change.event.kind = hmp::ActEvent::kEnable;
    change.event.enable = enable;
    change.change_cycle = epoch_cycle;
    pending.push_back(change);
  }

  void step() {
    if (++test_cycles > kWatchdogCycles) {
      throw Abort("cycle watchdog expired");
    }

    // drive inputs
    top->rst_n = (in_reset && !releasing) ? 0 : 1;
    top->cfg_enable = drive_enable;
    top->cfg_gain_out = static_cast<uint16_t>(drive_gain);
    top->cfg_swap_req = swap_state == 1;
    const bool feeding = !in_reset && feed;
    if (feeding) {
      ensure(2 * fed_pairs + 2);
    }
    const bool mark_now = tb::drive_stream(*top, feeding, stream, fed_pairs, pending_mark);
    drive_window();

    falling_edge();

    const bool out_valid = top->out_valid;
    const uint64_t out_data = top->out_data;
    const bool out_mark = top->out_mark;
    const bool ref_valid = top->ref_valid;
    const uint64_t ref_data = top->ref_data;
    const bool swap_ack = top->cfg_swap_ack;
    const bool stale = top->cfg_stale;
    const bool active_valid = top->cfg_active_valid;
    const uint32_t saturated = top->cfg_saturated;
    const bool commit_done = top->cfg_commit_done;
    const bool swap_mark = top->cfg_swap_mark;
    const bool cfg_out_valid = top->cfg_out_valid;
    const bool ack = top->win_ack;
    const bool err = top->win_err;

    rising_edge();
    check_assertions(tb::epoch_place(in_reset, epoch_cycle) + ", simulation time " + std::to_string(context->time()));

    if (in_reset) {
      // the first two reset cycles still show the registers of the traffic before it
      if (++reset_cycles > 2) {
        if (out_valid || ref_valid) {
          fail_once(reset_failed, "out or ref_out valid during reset");
        }
        if (ack || swap_ack || commit_done || swap_mark || saturated != 0) {
          fail_once(reset_failed, "an acknowledge or event during reset");
        }
      }
      return;
    }

    if (mark_now) {
      hmp::ActEvent event;
      event.kind = hmp::ActEvent::kGainOut;
      event.sample_index = 2 * fed_pairs;
      event.gain_out = drive_gain;
      events.push_back(event);
      in_marks.push_back(fed_pairs);
      pending_mark = -1;
      ++marks_in_flight;
    }
    if (feed) {
      ++fed_pairs;
    } else {
      ++idle_cycles;
    }

    // output stream
    if (cfg_out_valid != out_valid) {
      fail_once(out_valid_failed, "cfg.out_valid differs from out.valid at epoch cycle " +
                                      std::to_string(epoch_cycle));
    }
    if (out_valid) {
      if (first_out_cycle < 0) {
        first_out_cycle = static_cast<int64_t>(epoch_cycle);
        if (epoch_cycle == 0) {
          fail("out.valid high in cycle 0 after reset");
        }
      }
      const uint64_t pair = z_out.size() / 2;
      z_out.push_back(unpack_iq(static_cast<uint32_t>(out_data)));
      z_out.push_back(unpack_iq(static_cast<uint32_t>(out_data >> 32)));
      out_cycle.push_back(epoch_cycle);
      sat_bits.push_back(saturated);
      if (out_mark) {
        out_marks.push_back(pair);
        mark_out_cycles.push_back(epoch_cycle);
        if (marks_in_flight > 0) {
          --marks_in_flight;
        }
      }
      if (swap_mark) {
        swap_mark_pairs.push_back(pair);
      }
    } else {
      if (first_out_cycle >= 0) {
        fail("out.valid dropped at epoch cycle " + std::to_string(epoch_cycle) + " with a continuous input");
        first_out_cycle = -2;
      } else if (first_out_cycle == -1 && epoch_cycle > kLatencyLimit + idle_cycles) {
        fail("no output within " + std::to_string(kLatencyLimit) + " cycles");
        first_out_cycle = -2;
      }
      if (swap_mark) {
        fail("swap_mark without out.valid at epoch cycle " + std::to_string(epoch_cycle));
      }
    }
    if (ref_valid) {
      if (first_ref_cycle < 0) {
        first_ref_cycle = static_cast<int64_t>(epoch_cycle);
      }
      v_out.push_back(unpack_iq(static_cast<uint32_t>(ref_data)));
      v_out.push_back(unpack_iq(static_cast<uint32_t>(ref_data >> 32)));
    } else if (first_ref_cycle >= 0) {
      fail("ref_out.valid dropped at epoch cycle " + std::to_string(epoch_cycle));
      first_ref_cycle = -2;
    }
    if (commit_done) {
      commit_done_cycles.push_back(epoch_cycle);
    }
    saturated_pulses += (saturated & 1) + ((saturated >> 1) & 1);

    // status levels
    if (epoch_cycle >= stale_stable_from && stale != expect_stale) {
      fail_once(stale_failed, "stale " + std::to_string(stale) + ", expected " + std::to_string(expect_stale) +
                                  " at epoch cycle " + std::to_string(epoch_cycle));
    }
    if (epoch_cycle >= active_valid_stable_from && active_valid != expect_active_valid) {
      fail_once(active_failed, "active_valid " + std::to_string(active_valid) + ", expected " +
                                   std::to_string(expect_active_valid) + " at epoch cycle " +
                                   std::to_string(epoch_cycle));
    }

    // swap handshake
    if (swap_state == 1) {
      ++swap_cycles;
      if (swap_ack) {
        swap_state = 0;
        PendingSwitch change;
        change.event.kind = hmp::ActEvent::kSwap;
        change.event.bank = shadow;
        change.change_cycle = epoch_cycle;
        pending.push_back(change);
        ++swaps_done;
        if (!expect_active_valid) {
          expect_active_valid = true;
          active_valid_stable_from = epoch_cycle + 3;
        }
        max_swap_cycles = std::max(max_swap_cycles, swap_cycles);
      } else if (swap_cycles > kSwapAckLimit) {
        throw Abort("swap never acknowledged");
      }
    } else if (swap_ack) {
      fail("swap_ack without swap_req at epoch cycle " + std::to_string(epoch_cycle));
    }

    sample_window(ack, err);
    ++epoch_cycle;
  }

  void run(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) {
      step();
    }
  }

  // lut window
  // bits [15:14] and [31:30] of a window word are ignored, so they carry random bits
  void queue_entry(int branch, int entry, const Iq& value, int gap = 1) {
    const uint32_t field = (1u << hmp::kLutWidth) - 1u;
    const uint32_t spare = static_cast<uint32_t>(rng()) & 0xC000C000u;
    const uint32_t word = (static_cast<uint32_t>(value.i) & field) | ((static_cast<uint32_t>(value.q) & field) << 16);
    window_queue.push_back(WindowOp{static_cast<uint32_t>(branch * kBranchStride + entry), word | spare, gap});
  }

  void queue_bank(const LutBank& bank, bool shuffle, int max_gap = 1) {
    std::vector<std::pair<int, int>> order;
    for (int b = 0; b < kBranches; ++b) {
      for (int e = 0; e < kEntries; ++e) {
        order.emplace_back(b, e);
      }
    }
    if (shuffle) {
      std::shuffle(order.begin(), order.end(), rng);
    }
    std::uniform_int_distribution<int> gap(1, max_gap);
    for (const auto& [b, e] : order) {
      queue_entry(b, e, bank[b][e], gap(rng));
    }
  }

  bool window_idle() const { return !window_busy && window_queue.empty(); }

  void wait_window() {
    while (!window_idle()) {
      step();
    }
  }

  void drive_window() {
    if (!window_busy && window_gap == 0 && !window_queue.empty() && !in_reset && swap_state == 0) {
      current_op = window_queue.front();
      window_queue.pop_front();
      window_busy = true;
      window_cycles = 0;
    }
    top->win_req = window_busy;
    top->win_write = window_busy;
    top->win_addr = window_busy ? current_op.addr : 0;
    top->win_wdata = window_busy ? current_op.data : 0;
  }

  void sample_window(bool ack, bool err) {
    if (window_gap > 0) {
      --window_gap;
    }
    if (!window_busy) {
      if (ack) {
        fail("window ack without a request at epoch cycle " + std::to_string(epoch_cycle));
      }
      return;
    }
    ++window_cycles;
    if (!ack) {
      if (window_cycles == kWindowAckLimit + 1) {
        fail("LUT write to address " + std::to_string(current_op.addr) + " not acknowledged within " +
             std::to_string(kWindowAckLimit) + " cycles");
      }
      if (window_cycles > 64) {
        throw Abort("LUT write never acknowledged");
      }
      return;
    }
    if (err) {
      fail("window err on LUT address " + std::to_string(current_op.addr));
    }
    const int branch = static_cast<int>(current_op.addr) / kBranchStride;
    const int entry = static_cast<int>(current_op.addr) % kBranchStride;
    shadow[branch][entry] = Iq{hmp::lut_component(current_op.data), hmp::lut_component(current_op.data >> 16)};
    if (!written[branch][entry]) {
      written[branch][entry] = true;
      if (--unwritten == 0 && expect_stale) {
        expect_stale = false;
        // the clearing write may take effect up to two cycles after its acknowledge
        stale_stable_from = epoch_cycle + 3;
      }
    }
    window_busy = false;
    window_gap = current_op.gap;
  }

  // swap, held until acknowledged and serialized with the window
  void swap() {
    wait_window();
    if (expect_stale) {
      throw Abort("swap requested while the shadow is stale");
    }
    swap_state = 1;
    swap_cycles = 0;
    while (swap_state != 0) {
      step();
    }
  }

  uint64_t commit(int lead = 8) {
    if (pending_mark >= 0) {
      throw Abort("second marker scheduled before the first entered");
    }
    pending_mark = static_cast<int64_t>(fed_pairs) + lead;
    return static_cast<uint64_t>(pending_mark);
  }

  void settle_commit() {
    uint64_t guard = 0;
    while (commit_window_open()) {
      step();
      if (++guard > 1000) {
        throw Abort("marker never left the unit");
      }
    }
    run(4);
  }

  void drain() {
    const uint64_t target = (stream.size() + 1) / 2 + kDrainPairs;
    const double keep_amplitude = amplitude;
    const bool keep_full = full_scale;
    // the tail is too small to saturate at any gain, so every saturated sample has left the unit
    amplitude = 1000.0;
    full_scale = false;
    while (fed_pairs < target) {
      step();
    }
    amplitude = keep_amplitude;
    full_scale = keep_full;
  }

  hmp::ActResult model_run(const std::vector<Iq>& input, const std::vector<hmp::ActEvent>& list) const {
    return hmp::run_actuator(params, input, initial_bank, false, hmp::kUnityGain, list);
  }

  // finds the pair at which each direct change took effect, then compares everything
  hmp::ActResult check(bool count_saturation = true) {
    const std::vector<Iq> input(stream.begin(), stream.begin() + static_cast<int64_t>(2 * fed_pairs));
    const uint64_t emerged = z_out.size() / 2;
    const int64_t latency = first_out_cycle >= 0 ? first_out_cycle : 0;
    std::vector<hmp::ActEvent> known = events;
    std::vector<uint64_t> swap_pairs;
    located.clear();
    uint64_t previous_cycle = 0;
    for (const auto& change : pending) {
      // the first pair that can see the change leaves after it, the last enters just after it
      uint64_t low = 0;
      while (low < emerged && out_cycle[low] <= change.change_cycle) {
        ++low;
      }
      const uint64_t earliest = low;
      if (!located.empty()) {
        low = std::max(low, located.back());
      }
      const uint64_t high = std::min<uint64_t>(std::max(earliest + static_cast<uint64_t>(latency) + 4, low + 1), emerged);
      const auto before = model_run(input, known);
      std::vector<hmp::ActEvent> moved = known;
      hmp::ActEvent at_low = change.event;
      at_low.sample_index = 2 * low;
      moved.push_back(at_low);
      const auto after = model_run(input, moved);
      auto lane_equal = [](const std::vector<Iq>& a, const std::vector<Iq>& b, uint64_t pair) {
        return a[2 * pair] == b[2 * pair] && a[2 * pair + 1] == b[2 * pair + 1];
      };
      const bool is_swap = change.event.kind == hmp::ActEvent::kSwap;
      // a change never takes effect before one requested earlier
      for (uint64_t pair = earliest; pair < low && pair < emerged; ++pair) {
        if (!lane_equal(z_out, before.z, pair)) {
          fail(std::string(is_swap ? "swap" : "enable change") + " requested in epoch cycle " +
               std::to_string(change.change_cycle) + " changed pair " + std::to_string(pair) +
               ", before the change requested earlier took effect at pair " + std::to_string(low));
          write_order_case(change, previous_cycle, pair, low, before);
          break;
        }
      }
      bool distinguishable = false;
      for (uint64_t pair = low; pair < high; ++pair) {
        distinguishable = distinguishable || !lane_equal(before.z, after.z, pair);
      }
      uint64_t found = low;
      if (distinguishable) {
        found = high;
        for (uint64_t pair = low; pair < high; ++pair) {
          if (!lane_equal(z_out, before.z, pair)) {
            found = pair;
            break;
          }
        }
        if (found == high) {
          fail(std::string(is_swap ? "swap" : "enable change") + " at epoch cycle " +
               std::to_string(change.change_cycle) + " not seen at the output within " +
               std::to_string(latency + 4) + " pairs");
          found = low;
        }
      } else if (is_swap) {
        // not visible in the data, so the swap is placed where swap_mark says, if that is in range
        for (uint64_t pair : swap_mark_pairs) {
          if (pair >= low && pair < high) {
            found = pair;
          }
        }
      }
      located.push_back(found);
      previous_cycle = change.change_cycle;
      hmp::ActEvent event = change.event;
      event.sample_index = 2 * found;
      known.push_back(event);
      if (is_swap) {
        swap_pairs.push_back(found);
      }
    }

    const auto model = model_run(input, known);
    if (z_out.size() + 2 * kLatencyLimit < input.size()) {
      fail("only " + std::to_string(z_out.size()) + " output samples for " + std::to_string(input.size()));
    }
    compare("z (out)", z_out, model.z, input, known);
    compare("v (ref_out)", v_out, model.v, input, known);

    // markers and events
    const std::vector<uint64_t> expected_marks = tb::pairs_out(in_marks, emerged);
    if (expected_marks != out_marks) {
      fail("out.mark on " + std::to_string(out_marks.size()) + " pairs, expected on " +
           std::to_string(expected_marks.size()));
    }
    if (commit_done_cycles.size() != mark_out_cycles.size()) {
      fail("commit_done pulsed " + std::to_string(commit_done_cycles.size()) + " times for " +
           std::to_string(mark_out_cycles.size()) + " markers out");
    } else {
      for (size_t k = 0; k < commit_done_cycles.size(); ++k) {
        if (commit_done_cycles[k] < mark_out_cycles[k] || commit_done_cycles[k] > mark_out_cycles[k] + 1) {
          fail("commit_done in epoch cycle " + std::to_string(commit_done_cycles[k]) + ", marker left in " +
               std::to_string(mark_out_cycles[k]));
        }
      }
    }
    const std::vector<uint64_t> expected_swaps = tb::pairs_out(swap_pairs, emerged);
    if (expected_swaps != swap_mark_pairs) {
      std::string seen;
      for (uint64_t pair : swap_mark_pairs) {
        seen += " " + std::to_string(pair);
      }
      std::string expected;
      for (uint64_t pair : expected_swaps) {
        expected += " " + std::to_string(pair);
      }
      fail("swap_mark on pairs" + seen + ", the new bank starts at pairs" + expected);
    }
    if (count_saturation && saturated_pulses != model.saturated) {
      fail("saturated pulsed for " + std::to_string(saturated_pulses) + " samples, model saturates " +
           std::to_string(model.saturated));
      locate_saturation(input, known, model);
    }
    return model;
  }

  void write_order_case(const PendingSwitch& change, uint64_t previous_cycle, uint64_t first_changed,
                        uint64_t earlier_pair, const hmp::ActResult& before) {
    std::ofstream file(cases_path, std::ios::app);
    const bool is_swap = change.event.kind == hmp::ActEvent::kSwap;
    file << "case " << name_ << " order (MEM_DEPTH " << kDepth << ", LUT_ENTRIES " << kEntries << ")\n";
    file << "  rerun: tb_dpd_act --test " << name_ << "\n";
    file << "  stimulus: a change requested in epoch cycle " << previous_cycle << " reaches the output at pair "
         << earlier_pair << ", then "
         << (is_swap ? std::string("a swap is acknowledged")
                     : "cfg.enable is set to " + std::to_string(change.event.enable))
         << " in epoch cycle " << change.change_cycle << "\n";
    file << "  expected: the later request leaves every pair before " << earlier_pair << " as it was\n";
    file << "  seen: pairs " << first_changed << " to " << earlier_pair - 1 << " already changed\n";
    for (uint64_t pair = first_changed; pair < earlier_pair && pair < first_changed + 4; ++pair) {
      file << "    pair " << pair << " (out in epoch cycle " << out_cycle[pair] << "): expected "
           << text(before.z[2 * pair]) << " " << text(before.z[2 * pair + 1]) << ", seen " << text(z_out[2 * pair])
           << " " << text(z_out[2 * pair + 1]) << "\n";
    }
    file << "  the specification does not say which pair ENABLE reaches; the reading taken is that no enabled\n"
         << "  sample uses a bank older than the last completed swap\n\n";
  }

  // first sample where the count of saturated samples, taken with the output pairs, leaves the model's
  void locate_saturation(const std::vector<Iq>& input, const std::vector<hmp::ActEvent>& list,
                         const hmp::ActResult& model) {
    auto model_count = [&](uint64_t samples) {
      const std::vector<Iq> prefix(input.begin(), input.begin() + static_cast<int64_t>(samples));
      return model_run(prefix, list).saturated;
    };
    std::vector<uint64_t> seen_count(sat_bits.size() * 2 + 1, 0);
    for (size_t pair = 0; pair < sat_bits.size(); ++pair) {
      seen_count[2 * pair + 1] = seen_count[2 * pair] + (sat_bits[pair] & 1);
      seen_count[2 * pair + 2] = seen_count[2 * pair + 1] + ((sat_bits[pair] >> 1) & 1);
    }
    const uint64_t limit = std::min<uint64_t>(seen_count.size() - 1, input.size());
    constexpr uint64_t kChunk = 128;
    uint64_t chunk = 0;
    while (chunk + kChunk <= limit && model_count(chunk + kChunk) == seen_count[chunk + kChunk]) {
      chunk += kChunk;
    }
    uint64_t first = chunk + 1;
    while (first <= limit && model_count(first) == seen_count[first]) {
      ++first;
    }
    if (first > limit) {
      return;
    }
    const uint64_t n = first - 1;
    std::ofstream file(cases_path, std::ios::app);
    file << "case " << name_ << " saturated (MEM_DEPTH " << kDepth << ", LUT_ENTRIES " << kEntries << ", seed "
         << seed_ << ")\n";
    file << "  rerun: tb_dpd_act --test " << name_ << "\n";
    file << "  counts leave the model at sample " << n << " (lane " << n % 2 << ")\n";
    int32_t gain = hmp::kUnityGain;
    for (const auto& event : list) {
      if (event.kind == hmp::ActEvent::kGainOut && event.sample_index <= n) {
        gain = event.gain_out;
      }
    }
    file << "  gain_out in force " << gain << "\n";
    const uint64_t low = n >= 4 ? n - 4 : 0;
    for (uint64_t k = low; k < n + 4 && k < input.size() && k / 2 < sat_bits.size(); ++k) {
      file << "  sample " << k << ": x " << text(input[k]) << ", model v " << text(model.v[k]) << ", z "
           << text(model.z[k]) << ", saturated bit seen " << ((sat_bits[k / 2] >> (k % 2)) & 1) << "\n";
    }
    file << "  the model counts " << model_count(first) - model_count(n) << " saturated sample here\n\n";
  }

  void compare(const std::string& what, const std::vector<Iq>& seen, const std::vector<Iq>& expected,
               const std::vector<Iq>& input, const std::vector<hmp::ActEvent>& list) {
    std::vector<uint64_t> mismatches;
    for (uint64_t n = 0; n < seen.size() && n < expected.size(); ++n) {
      if (seen[n] != expected[n]) {
        mismatches.push_back(n);
      }
    }
    if (mismatches.empty()) {
      return;
    }
    const uint64_t first = mismatches.front();
    fail(std::to_string(mismatches.size()) + " samples of " + what + " differ from the model, first at sample " +
         std::to_string(first) + ": expected " + text(expected[first]) + ", seen " + text(seen[first]));
    std::ofstream file(cases_path, std::ios::app);
    if (!file) {
      return;
    }
    file << "case " << name_ << " " << what << " (MEM_DEPTH " << kDepth << ", LUT_ENTRIES " << kEntries
         << ", seed " << seed_ << ")\n";
    file << "  rerun: tb_dpd_act --test " << name_ << "\n";
    for (const auto& event : list) {
      file << "  sample " << event.sample_index << ": ";
      switch (event.kind) {
        case hmp::ActEvent::kSwap:
          file << "swap to a new bank\n";
          break;
        case hmp::ActEvent::kEnable:
          file << "enable " << event.enable << "\n";
          break;
        case hmp::ActEvent::kGainOut:
          file << "gain_out " << event.gain_out << " (marker)\n";
          break;
      }
    }
    // the bank in force at the first mismatch
    const LutBank* bank = &initial_bank;
    bool enabled = false;
    for (const auto& event : list) {
      if (event.sample_index <= first && event.kind == hmp::ActEvent::kSwap) {
        bank = &event.bank;
      }
      if (event.sample_index <= first && event.kind == hmp::ActEvent::kEnable) {
        enabled = event.enable;
      }
    }
    if (enabled) {
      for (int b = 0; b < kBranches; ++b) {
        file << "  L" << b << ":";
        for (int e = 0; e < kEntries; ++e) {
          file << " " << (*bank)[b][e].i << "," << (*bank)[b][e].q;
        }
        file << "\n";
      }
    }
    const uint64_t low = first >= static_cast<uint64_t>(kDepth) ? first - kDepth : 0;
    for (uint64_t n = low; n <= first + 1 && n < input.size(); ++n) {
      file << "  x[" << n << "] = " << text(input[n]) << "\n";
    }
    int shown = 0;
    for (uint64_t n : mismatches) {
      if (++shown > 6) {
        break;
      }
      file << "  " << what << "[" << n << "]: expected " << text(expected[n]) << ", seen " << text(seen[n]) << "\n";
    }
    file << "  " << mismatches.size() << " samples differ in all\n\n";
  }

  // writes a bank, swaps it in and enables the actuator once the new bank has reached the output, so that
  // only enable_after_swap tests the order of the two
  void load(const LutBank& bank) {
    queue_bank(bank, true);
    swap();
    run(kLatencyLimit);
    set_enable(true);
  }

  std::string name_;
  uint64_t seed_;
  hmp::Params params;
  LutBank initial_bank = empty_bank();

  bool in_reset = false;
  bool releasing = false;
  int reset_cycles = 0;
  uint64_t test_cycles = 0;
  uint64_t epoch_cycle = 0;
  double amplitude = 20000.0;
  bool full_scale = false;
  // the input is idle while feed is low, as it is after reset until the chain ahead primes
  bool feed = true;
  uint64_t idle_cycles = 0;

  std::vector<Iq> stream;
  uint64_t fed_pairs = 0;
  std::vector<Iq> z_out;
  std::vector<Iq> v_out;
  std::vector<uint64_t> out_cycle;
  std::vector<uint32_t> sat_bits;
  std::vector<uint64_t> in_marks;
  std::vector<uint64_t> out_marks;
  std::vector<uint64_t> mark_out_cycles;
  std::vector<uint64_t> commit_done_cycles;
  std::vector<uint64_t> swap_mark_pairs;
  std::vector<hmp::ActEvent> events;
  std::vector<PendingSwitch> pending;
  std::vector<uint64_t> located;
  uint64_t saturated_pulses = 0;
  int64_t first_out_cycle = -1;
  int64_t first_ref_cycle = -1;
  int64_t pending_mark = -1;
  int marks_in_flight = 0;

  bool drive_enable = false;
  int32_t drive_gain = hmp::kUnityGain;
  int swap_state = 0;
  int swap_cycles = 0;
  int max_swap_cycles = 0;
  int swaps_done = 0;

  std::deque<WindowOp> window_queue;
  WindowOp current_op;
  bool window_busy = false;
  int window_gap = 0;
  int window_cycles = 0;

  LutBank shadow = empty_bank();
  std::vector<std::vector<bool>> written;
  int unwritten = kBranches * kEntries;
  bool expect_stale = true;
  uint64_t stale_stable_from = 0;
  bool expect_active_valid = false;
  uint64_t active_valid_stable_from = 0;

  bool reset_failed = false;
  bool out_valid_failed = false;
  bool stale_failed = false;
  bool active_failed = false;
};

// tests

void test_identity(Bench& bench) {
  bench.reset(2);
  bench.load(hmp::identity_bank(bench.params));
  bench.run(400);
  bench.amplitude = 46000.0;
  bench.run(400);
  bench.drain();
  const auto model = bench.check();
  // independent of the model: the identity bank and bypass both give v = x, and unity gain z = v
  uint64_t differing = 0;
  for (uint64_t n = 0; n < bench.v_out.size(); ++n) {
    differing += bench.v_out[n] != bench.stream[n] ? 1 : 0;
  }
  for (uint64_t n = 0; n < bench.z_out.size(); ++n) {
    differing += bench.z_out[n] != bench.stream[n] ? 1 : 0;
  }
  if (differing > 0) {
    bench.fail(std::to_string(differing) + " samples with v or z different from x under the identity bank");
  }
  expect_stimulus(bench, model.saturated == 0, "no saturation at unity gain");
}

void test_enable_after_swap(Bench& bench) {
  bench.reset(2);
  // firmware order: the swap access completes, then ENABLE is written two cycles later
  bench.queue_bank(smooth_bank(0.5, 0.3, 0.1), true);
  bench.swap();
  bench.run(2);
  bench.set_enable(true);
  bench.run(200);
  // a second swap followed by a disable and an enable
  bench.queue_bank(random_bank(bench.rng, 4000), true);
  bench.swap();
  bench.set_enable(false);
  bench.run(2);
  bench.set_enable(true);
  bench.run(200);
  bench.drain();
  bench.check();
}

void test_random_lut(Bench& bench) {
  bench.reset(2);
  bench.load(random_bank(bench.rng, 1500));
  bench.run(600);
  // full-scale words, and a bank with gain above one, saturate
  bench.full_scale = true;
  bench.run(300);
  bench.full_scale = false;
  bench.queue_bank(random_bank(bench.rng, hmp::kLutMax), true);
  bench.swap();
  bench.run(300);
  bench.full_scale = true;
  bench.run(300);
  bench.full_scale = false;
  bench.amplitude = 3000.0;
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, model.saturated > 100, "saturated samples");
}

void test_bypass_latency(Bench& bench) {
  bench.reset(2);
  // a gain without a marker stays in the shadow, so the model keeps unity gain
  bench.set_gain(12000);
  bench.run(200);
  const int64_t bypass_latency = bench.first_out_cycle;
  bench.load(smooth_bank(0.4, 0.3, 0.05));
  bench.run(300);
  bench.set_enable(false);
  bench.run(300);
  bench.set_enable(true);
  bench.run(300);
  bench.drain();
  bench.check();
  bench.note = "latency " + std::to_string(bypass_latency) + " cycles";
  expect_stimulus(bench, bench.pending.size() == 4, "three enable changes and a swap");
}

void test_gain_out_commit(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_bank(0.2, 0.1, 0.02));
  bench.set_gain(9000);
  bench.commit(10);
  bench.settle_commit();
  bench.run(100);
  // a shadow change without a marker has no effect
  bench.set_gain(-20000);
  bench.run(200);
  bench.set_gain(32767);
  bench.commit(3);
  bench.settle_commit();
  bench.run(100);
  bench.set_enable(false);
  bench.run(50);
  bench.set_gain(-32768);
  bench.amplitude = 30000.0;
  bench.commit(20);
  bench.settle_commit();
  bench.amplitude = 20000.0;
  bench.run(100);
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, bench.mark_out_cycles.size() == 3, "three markers out");
  expect_stimulus(bench, model.saturated > 0, "saturation from the output gain");
}

void test_swap_mid_stream(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_bank(0.5, 0.4, 0.1));
  bench.run(100);
  for (int k = 0; k < 6; ++k) {
    // alternate banks that differ everywhere
    bench.queue_bank(k % 2 == 0 ? smooth_bank(-0.3, -0.6, 0.2) : random_bank(bench.rng, 3000), k % 3 == 0,
                     1 + k % 2);
    bench.swap();
    bench.run(30 + 17 * k);
  }
  bench.drain();
  bench.check();
  expect_stimulus(bench, bench.swaps_done == 7, "seven swaps");
  bench.note = "longest swap handshake " + std::to_string(bench.max_swap_cycles) + " cycles";
}

void test_stale(Bench& bench) {
  bench.reset(2);
  // every entry but the last, some twice, keeps the shadow stale
  const LutBank bank = smooth_bank(0.3, 0.2, 0.05);
  for (int b = 0; b < kBranches; ++b) {
    for (int e = 0; e < kEntries; ++e) {
      if (b != kBranches - 1 || e != kEntries - 1) {
        bench.queue_entry(b, e, bank[b][e], 1 + (e % 3));
      }
    }
  }
  for (int e = 0; e < kEntries; e += 3) {
    bench.queue_entry(0, e, bank[0][e], 1);
  }
  bench.wait_window();
  bench.run(20);
  expect_stimulus(bench, bench.expect_stale, "a stale shadow before the last entry");
  bench.queue_entry(kBranches - 1, kEntries - 1, bank[kBranches - 1][kEntries - 1], 1);
  bench.wait_window();
  bench.run(20);
  bench.swap();
  bench.run(20);
  bench.set_enable(true);
  bench.run(200);
  bench.drain();
  bench.check();
  expect_stimulus(bench, !bench.expect_stale && bench.expect_active_valid, "a clean shadow and a valid bank");
}

void test_commit_after_reset(Bench& bench) {
  bench.reset(2);
  // a marker on the very first pair after reset, then one shortly after
  bench.set_gain(12345);
  bench.commit(0);
  bench.settle_commit();
  bench.set_gain(-16384);
  bench.commit(5);
  bench.settle_commit();
  bench.run(100);
  bench.drain();
  bench.check();
  expect_stimulus(bench, bench.mark_out_cycles.size() == 2, "two markers out");
}

// The LUT is loaded, swapped and enabled before the first pair after reset, so the first pairs
// take their memory terms from the cleared history.
void test_enable_before_traffic(Bench& bench) {
  bench.reset(2);
  bench.feed = false;
  bench.queue_bank(random_bank(bench.rng, hmp::kLutMax), true);
  bench.swap();
  bench.set_enable(true);
  bench.run(8);
  bench.feed = true;
  bench.run(200);
  bench.drain();
  bench.check();
  expect_stimulus(bench, bench.first_out_cycle > static_cast<int64_t>(bench.idle_cycles),
                  "every pair enters after the swap and the enable");
}

void test_enable_switching(Bench& bench) {
  bench.reset(2);
  bench.load(smooth_bank(0.6, 0.5, 0.1));
  std::uniform_int_distribution<int> hold(1, 40);
  for (int k = 0; k < 16; ++k) {
    bench.run(static_cast<uint64_t>(hold(bench.rng)));
    bench.set_enable(!bench.drive_enable);
  }
  bench.run(100);
  bench.drain();
  bench.check();
}

void test_reset_mid_traffic(Bench& bench) {
  bench.reset(2);
  bench.set_gain(10000);
  bench.commit();
  bench.settle_commit();
  bench.load(smooth_bank(0.4, 0.2, 0.1));
  bench.run(200);
  bench.queue_bank(random_bank(bench.rng, hmp::kLutMax), false);
  bench.run(40);
  bench.check(false);
  bench.reset(3);

  // stale again with nothing active, and the first write in cycle 0
  bench.queue_bank(random_bank(bench.rng, hmp::kLutMax), true);
  bench.run(300);
  bench.swap();
  bench.run(kLatencyLimit);
  bench.set_enable(true);
  bench.run(300);
  bench.drain();
  bench.check();
}

void test_random(Bench& bench) {
  bench.reset(1 + static_cast<int>(bench.rng() % 4));
  std::mt19937_64& rng = bench.rng;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  bench.load(random_bank(rng, 5000));
  for (int round = 0; round < 40; ++round) {
    bench.amplitude = 1000.0 + 45000.0 * unit(rng);
    bench.full_scale = unit(rng) < 0.15;
    const int action = static_cast<int>(rng() % 4);
    if (action == 0) {
      bench.queue_bank(random_bank(rng, static_cast<int32_t>(250 + rng() % 7942)), true,
                       1 + static_cast<int>(rng() % 3));
      bench.swap();
    } else if (action == 1) {
      bench.set_enable(!bench.drive_enable);
    } else if (action == 2) {
      bench.set_gain(static_cast<int32_t>(rng() % 65536) - 32768);
      bench.commit(1 + static_cast<int>(rng() % 20));
    }
    bench.run(20 + rng() % 200);
    bench.settle_commit();
  }
  bench.full_scale = false;
  bench.drain();
  const auto model = bench.check();
  expect_stimulus(bench, model.saturated > 0 && bench.swaps_done > 3, "saturation and several swaps");
}

const tb::Test<Bench> kTests[] = {
    {"identity", test_identity, 1, false},
    {"random_lut", test_random_lut, 2, false},
    {"enable_after_swap", test_enable_after_swap, 12, false},
    {"bypass_latency", test_bypass_latency, 3, false},
    {"gain_out_commit", test_gain_out_commit, 4, false},
    {"swap_mid_stream", test_swap_mid_stream, 5, false},
    {"stale", test_stale, 6, false},
    {"enable_switching", test_enable_switching, 7, false},
    {"commit_after_reset", test_commit_after_reset, 11, false},
    {"enable_before_traffic", test_enable_before_traffic, 13, false},
    {"reset_mid_traffic", test_reset_mid_traffic, 8, false},
    {"random_init", test_random, 9, true},
    {"random_traffic", test_random, 10, true},
};

}  // namespace

int main(int argc, char** argv) {
  return tb::run_tests(argc, argv, kTests, cases_path, "MEM_DEPTH " + std::to_string(kDepth) + ", LUT_ENTRIES " + std::to_string(kEntries));
}
