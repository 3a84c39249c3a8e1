#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../common/tb_common.h"
#include "Vtb_regs.h"
#include "hmp_model.h"
#include "verilated.h"

namespace {

using tb::Abort;

constexpr uint64_t kWatchdogCycles = 200000;

// register offsets and fields of the specification
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kSampleCount = 0x018;
constexpr uint32_t kCommitTs = 0x01C;
constexpr uint32_t kUnderflow0 = 0x028;
constexpr uint32_t kUnderflow1 = 0x02C;
constexpr uint32_t kCarEnable = 0x040;
constexpr uint32_t kCar0Freq = 0x044;
constexpr uint32_t kCar1Freq = 0x048;
constexpr uint32_t kCar0Gain = 0x04C;
constexpr uint32_t kCar1Gain = 0x050;
constexpr uint32_t kCfrCtrl = 0x060;
constexpr uint32_t kCfr1Thresh = 0x064;
constexpr uint32_t kCfr2Thresh = 0x068;
constexpr uint32_t kDpdGout = 0x084;
constexpr uint32_t kGuardCtrl = 0x100;
constexpr uint32_t kGuardPowerLimit = 0x104;
constexpr uint32_t kGuardPeakLimit = 0x108;
constexpr uint32_t kGuardPeakCount = 0x10C;
constexpr uint32_t kGuardRampStep = 0x110;
constexpr uint32_t kHistCtrl = 0x120;
constexpr uint32_t kHistLen = 0x124;
constexpr uint32_t kHistStatus = 0x128;
constexpr uint32_t kPulseTable1 = 0x2000;
constexpr uint32_t kLutWindow = 0x1000;

constexpr uint32_t kCommit = 1u << 0;
constexpr uint32_t kClearCounters = 1u << 1;
constexpr uint32_t kStatusArmed = 1u << 0;
constexpr uint32_t kStatusInFlight = 1u << 1;
constexpr uint32_t kGuardEnable = 1u << 0;
constexpr uint32_t kGuardMute = 1u << 1;
constexpr uint32_t kGuardRelease = 1u << 2;
constexpr uint32_t kGuardHistStart = 1u << 4;

enum IrqBit { kCommitDone, kUnderflow, kCfrClip, kDacSat, kGuardTrip, kHistDone, kTableErr, kSwapDone, kTransmitIrqs };

std::string cases_path = "build/unit/cases/regs.txt";

// unit events driven in one cycle
struct Events {
  uint32_t underflow = 0;
  uint32_t clip = 0;
  uint32_t table_error = 0;
  uint32_t saturated = 0;
  bool commit_done = false;
  bool swap_mark = false;
  bool trip = false;
  bool hist_done = false;
};

// a request that the register file passed to the LUT window
struct LutRequest {
  bool write;
  uint32_t addr;
  uint32_t wdata;
};

struct Access {
  int64_t setup_cycle = 0;
  int64_t complete_cycle = 0;
  uint32_t rdata = 0;
  bool slverr = false;
};

// a committed or direct register with its reset value and writable bits
struct Register {
  uint32_t offset;
  uint32_t reset;
  uint32_t mask;
  bool committed;
};

const Register kRegisters[] = {
    {kCarEnable, 0, 0x3, true},
    {kCar0Freq, 0, 0xFFFFFFFF, true},
    {kCar1Freq, 0, 0xFFFFFFFF, true},
    {kCar0Gain, 0x4000, 0xFFFF, true},
    {kCar1Gain, 0x4000, 0xFFFF, true},
    {kCfrCtrl, 0, 0x3, true},
    {kCfr1Thresh, 0xFFFF, 0xFFFF, true},
    {kCfr2Thresh, 0xFFFF, 0xFFFF, true},
    {kDpdGout, 0x4000, 0xFFFF, true},
    {kGuardPowerLimit, 0x7FFFFFFF, 0x7FFFFFFF, false},
    {kGuardPeakLimit, 0x7FFFFFFF, 0x7FFFFFFF, false},
    {kGuardPeakCount, 0, 0xFFFF, false},
    {kGuardRampStep, 0x100, 0x7FFF, false},
    {kHistCtrl, 0, 0x11F, false},
    {kHistLen, 0, 0xFFFFFF, false},
    {kIrqEnable, 0, 0x3FF, false},
};

class Bench : public tb::BenchBase<Vtb_regs> {
 public:
  Bench(const std::string& name, uint64_t seed, bool random_init) : BenchBase(seed, random_init), name_(name) {}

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
    events.clear();
    strobes.clear();
    out_valid_count = 0;
    commit_starts.clear();
  }

  Events& at(int64_t cycle) {
    if (cycle < epoch_cycle) {
      throw Abort("event placed in the past");
    }
    return events[cycle];
  }

  // frame strobe high in [first, first + length)
  void strobe(int64_t first, int length) {
    for (int k = 0; k < length; ++k) {
      strobes[first + k] = true;
    }
  }

  void step() {
    if (++test_cycles > kWatchdogCycles) {
      throw Abort("cycle watchdog expired");
    }
    Events now;
    auto found = events.find(epoch_cycle);
    if (!in_reset && found != events.end()) {
      now = found->second;
      events.erase(found);
    }
    const bool out_valid = !in_reset && out_valid_on && (epoch_cycle % 3 != 1);

    top->rst_n = (in_reset && !port_released) ? 0 : 1;
    top->psel = apb_phase > 0;
    top->penable = apb_phase == 2;
    top->pwrite = apb.write;
    top->paddr = apb.addr;
    top->pwdata = apb.data;
    top->pstrb = apb.strobe;
    top->frame_strobe = !in_reset && strobes.count(epoch_cycle) > 0;
    top->underflow = now.underflow;
    top->cfr_clip = now.clip;
    top->table_error = now.table_error;
    top->table_valid = 0;
    top->dpd_stale = 1;
    top->dpd_active_valid = 0;
    top->dpd_saturated = now.saturated;
    top->dpd_commit_done = now.commit_done;
    top->dpd_swap_mark = now.swap_mark;
    top->dpd_out_valid = out_valid;
    top->guard_trip = now.trip;
    top->guard_hist_done = now.hist_done;
    top->guard_hist_busy = 0;
    top->guard_count = 0;

    falling_edge();
    const bool pready = top->pready;
    const bool pslverr = top->pslverr;
    const uint32_t prdata = top->prdata;
    const bool commit_start = top->commit_start;
    const bool mute = top->guard_mute;
    const bool release = top->guard_release;
    irq_line = top->irq;
    if (!in_reset && top->lut_request) {
      lut_requests.push_back({static_cast<bool>(top->lut_request_write), top->lut_request_addr,
                              top->lut_request_wdata});
    }

    // The leaves hold no driven value before the first edge, so that edge is not checked.
    context->assertOn(leaf_known);
    rising_edge();
    leaf_known = true;
    check_assertions(tb::epoch_place(in_reset, epoch_cycle));

    const bool unit_in_reset = leaf_low;
    leaf_low = top->rst_n == 0;
    if (in_reset) {
      if (unit_in_reset && (pready || pslverr || prdata != 0 || irq_line)) {
        fail("APB or irq active during reset");
      }
      return;
    }
    if (commit_start) {
      commit_starts.push_back(epoch_cycle);
    }
    if (mute || release) {
      guard_pulses.push_back(epoch_cycle);
    }
    if (apb_phase == 1) {
      apb_phase = 2;
    } else if (apb_phase == 2 && pready) {
      apb_phase = 0;
      last.complete_cycle = epoch_cycle;
      last.rdata = prdata;
      last.slverr = pslverr;
      apb_done = true;
    }
    if (out_valid) {
      ++out_valid_count;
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

  // one APB transfer, set up in the current cycle; registers complete in the next
  Access access(bool write, uint32_t addr, uint32_t data, uint32_t strobe = 0xF) {
    apb.write = write;
    apb.addr = addr;
    apb.data = data;
    apb.strobe = write ? strobe : 0;
    apb_phase = 1;
    apb_done = false;
    last = Access{};
    last.setup_cycle = epoch_cycle;
    for (int k = 0; k < 200 && !apb_done; ++k) {
      step();
    }
    if (!apb_done) {
      throw Abort("APB access never completed");
    }
    apb = ApbDrive{};
    return last;
  }

  uint32_t read(uint32_t addr) {
    const Access result = access(false, addr, 0);
    if (result.slverr) {
      fail("read of 0x" + hex(addr) + " got PSLVERR");
    }
    return result.rdata;
  }

  void write(uint32_t addr, uint32_t data) {
    const Access result = access(true, addr, data);
    if (result.slverr) {
      fail("write of 0x" + hex(data) + " to 0x" + hex(addr) + " got PSLVERR");
    }
  }

  void refused(uint32_t addr, uint32_t data, const std::string& why) {
    const Access result = access(true, addr, data);
    if (!result.slverr) {
      fail("write of 0x" + hex(data) + " to 0x" + hex(addr) + " was accepted, " + why);
    }
  }

  static std::string hex(uint32_t value) {
    char buffer[16];
    std::snprintf(buffer, sizeof buffer, "%08x", value);
    return buffer;
  }

  struct ApbDrive {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strobe = 0;
  };

  std::string name_;

  bool in_reset = false;
  // rst_n driven high again while the unit is still in reset, and the unit's own reset
  bool port_released = false;
  bool leaf_low = false;
  bool leaf_known = false;
  uint64_t test_cycles = 0;
  int64_t epoch_cycle = 0;
  std::map<int64_t, Events> events;
  std::map<int64_t, bool> strobes;
  bool out_valid_on = false;
  uint64_t out_valid_count = 0;
  std::vector<int64_t> commit_starts;
  std::vector<int64_t> guard_pulses;
  std::vector<LutRequest> lut_requests;
  bool irq_line = false;

  ApbDrive apb;
  int apb_phase = 0;
  bool apb_done = false;
  Access last;
};

void expect_equal(Bench& bench, uint32_t seen, uint32_t expected, const std::string& what) {
  if (seen != expected) {
    bench.fail(what + ": 0x" + Bench::hex(seen) + ", expected 0x" + Bench::hex(expected));
  }
}

void set_event(Events& events, int bit) {
  switch (bit) {
    case kCommitDone:
      events.commit_done = true;
      break;
    case kUnderflow:
      events.underflow = 1;
      break;
    case kCfrClip:
      events.clip = 2;
      break;
    case kDacSat:
      events.saturated = 1;
      break;
    case kGuardTrip:
      events.trip = true;
      break;
    case kHistDone:
      events.hist_done = true;
      break;
    case kTableErr:
      events.table_error = 1;
      break;
    default:
      events.swap_mark = true;
      break;
  }
}

// tests

// reset values, and an access set up in cycle 0 completes in cycle 2
void test_reset_values(Bench& bench) {
  bench.reset(3);
  const Access first = bench.access(false, kId, 0);
  if (first.setup_cycle != 0 || first.complete_cycle != 2 || first.rdata != 0x484D5031u || first.slverr) {
    bench.fail("ID read set up in cycle " + std::to_string(first.setup_cycle) + " completed in cycle " +
               std::to_string(first.complete_cycle) + " with 0x" + Bench::hex(first.rdata));
  }
  for (const auto& reg : kRegisters) {
    expect_equal(bench, bench.read(reg.offset), reg.reset, "reset value of 0x" + Bench::hex(reg.offset));
  }
  expect_equal(bench, bench.read(kCtrl), 0, "CTRL after reset");
  expect_equal(bench, bench.read(kStatus), 0x4, "STATUS after reset");
  expect_equal(bench, bench.read(kIrqStatus), 0, "IRQ_STATUS after reset");
  expect_equal(bench, bench.read(kGuardCtrl), 0, "GUARD_CTRL after reset");
  expect_equal(bench, bench.read(kUnderflow0), 0, "UNDERFLOW0 after reset");
}

// every writable bit reads back, and the other bits read zero
void test_read_write(Bench& bench) {
  bench.reset(2);
  std::map<uint32_t, uint32_t> expected;
  for (const auto& reg : kRegisters) {
    expected[reg.offset] = reg.reset;
  }
  for (int round = 0; round < 200; ++round) {
    const Register& reg = kRegisters[bench.rng() % (sizeof kRegisters / sizeof kRegisters[0])];
    if (bench.rng() % 2) {
      const uint32_t value = static_cast<uint32_t>(bench.rng());
      bench.write(reg.offset, value);
      expected[reg.offset] = value & reg.mask;
    } else {
      expect_equal(bench, bench.read(reg.offset), expected[reg.offset], "read of 0x" + Bench::hex(reg.offset));
    }
  }
  bench.refused(kStatus, 1, "STATUS is read-only");
  bench.refused(kCar0Gain + 2, 1, "the address is not aligned");
  const Access partial = bench.access(true, kCar0Gain, 0x1234, 0x3);
  if (!partial.slverr) {
    bench.fail("a write with a partial strobe was accepted");
  }
  expect_equal(bench, bench.read(kCar0Gain), expected[kCar0Gain], "CAR0_GAIN after refused writes");
}

// a W1C write of IRQ_STATUS in the cycle of a new event leaves that bit set
void test_irq_clear_same_cycle(Bench& bench) {
  bench.reset(2);
  bench.write(kIrqEnable, 0xFF);
  for (int bit = 0; bit < kTransmitIrqs; ++bit) {
    set_event(bench.at(bench.epoch_cycle + 1), bit);
    bench.run(3);
    expect_equal(bench, bench.read(kIrqStatus), 1u << bit, "IRQ_STATUS after one event");

    // the write completes two cycles after its setup, together with a second event of the same bit
    set_event(bench.at(bench.epoch_cycle + 2), bit);
    const Access clear = bench.access(true, kIrqStatus, 1u << bit);
    if (clear.slverr || clear.complete_cycle != clear.setup_cycle + 2) {
      bench.fail("W1C write of IRQ_STATUS did not complete with one wait state");
    }
    bench.run(1);
    expect_equal(bench, bench.read(kIrqStatus), 1u << bit, "IRQ_STATUS after a W1C and an event in one cycle");
    if (!bench.irq_line) {
      bench.fail("irq low with bit " + std::to_string(bit) + " set and enabled");
    }
    bench.write(kIrqStatus, 1u << bit);
    bench.run(1);
    expect_equal(bench, bench.read(kIrqStatus), 0, "IRQ_STATUS after a W1C alone");
    if (bench.irq_line) {
      bench.fail("irq high with IRQ_STATUS clear");
    }
  }
}

// CLEAR_COUNTERS in the cycle of an underflow restarts the counter from that cycle's events
void test_clear_same_cycle(Bench& bench) {
  bench.reset(2);
  for (int k = 0; k < 5; ++k) {
    bench.at(bench.epoch_cycle + 1 + 2 * k).underflow = 3;
  }
  bench.run(12);
  expect_equal(bench, bench.read(kUnderflow0), 5, "UNDERFLOW0 after five underflows");
  bench.at(bench.epoch_cycle + 2).underflow = 1;
  const Access clear = bench.access(true, kCtrl, kClearCounters);
  if (clear.slverr) {
    bench.fail("CLEAR_COUNTERS got PSLVERR");
  }
  bench.run(1);
  expect_equal(bench, bench.read(kUnderflow0), 1, "UNDERFLOW0 after a clear with an underflow in its cycle");
  expect_equal(bench, bench.read(kUnderflow1), 0, "UNDERFLOW1 after a clear");
  bench.at(bench.epoch_cycle + 1).underflow = 2;
  bench.run(3);
  expect_equal(bench, bench.read(kUnderflow1), 1, "UNDERFLOW1 after one more underflow");
  expect_equal(bench, bench.read(kCtrl), 0, "CTRL reads zero");
}

// CTRL.COMMIT completing in the cycle of a frame strobe edge waits for the next edge
void test_commit_frame_edge(Bench& bench) {
  bench.reset(2);
  bench.out_valid_on = true;
  bench.write(kIrqEnable, 1u << kCommitDone);
  bench.write(kCar0Freq, 0x12345678);

  // the write completes two cycles after its setup, where the strobe rises
  bench.strobe(bench.epoch_cycle + 2, 3);
  const Access commit = bench.access(true, kCtrl, kCommit);
  if (commit.slverr) {
    bench.fail("COMMIT got PSLVERR");
  }
  bench.run(10);
  expect_equal(bench, bench.read(kStatus) & 0x3, kStatusArmed, "STATUS after a commit in the cycle of an edge");
  if (!bench.commit_starts.empty()) {
    bench.fail("the edge in the cycle of the commit write was taken");
  }

  // the next edge is taken, the commit start follows in the next cycle
  const int64_t edge = bench.epoch_cycle + 4;
  bench.strobe(edge, 2);
  bench.run(10);
  if (bench.commit_starts.size() != 1 || bench.commit_starts[0] != edge + 1) {
    bench.fail("commit start not in the cycle after the edge in cycle " + std::to_string(edge));
  }
  expect_equal(bench, bench.read(kStatus) & 0x3, kStatusInFlight, "STATUS in flight");

  // commit done sets the stamp and the interrupt
  const int64_t done = bench.epoch_cycle + 5;
  bench.at(done).commit_done = true;
  bench.run_to(done);
  const uint64_t stamp = 2 * bench.out_valid_count;
  bench.run(3);
  expect_equal(bench, bench.read(kStatus) & 0x3, 0, "STATUS after the commit");
  expect_equal(bench, bench.read(kCommitTs), static_cast<uint32_t>(stamp), "COMMIT_TS");
  expect_equal(bench, bench.read(kIrqStatus) & 1, 1, "COMMIT_DONE");
}

// from arming until the commit is over, COMMIT and committed registers refuse writes
void test_commit_refusals(Bench& bench) {
  bench.reset(2);
  bench.write(kCfr1Thresh, 5000);
  bench.write(kCtrl, kCommit);
  for (int phase = 0; phase < 2; ++phase) {
    const std::string when = phase == 0 ? "while armed" : "in flight";
    bench.refused(kCtrl, kCommit, "a second COMMIT " + when);
    for (const auto& reg : kRegisters) {
      if (reg.committed) {
        bench.refused(reg.offset, 0x55, "a committed register " + when);
      }
    }
    bench.refused(kPulseTable1 + 4 * 7, 0x11112222, "a pulse-table word " + when);
    bench.write(kGuardRampStep, 0x200 + phase);
    expect_equal(bench, bench.read(kCfr1Thresh), 5000, "CFR1_THRESH " + when);
    if (phase == 0) {
      bench.strobe(bench.epoch_cycle + 1, 1);
      bench.run(4);
    }
  }
  bench.at(bench.epoch_cycle + 1).commit_done = true;
  bench.run(3);
  bench.write(kCfr1Thresh, 6000);
  expect_equal(bench, bench.read(kCfr1Thresh), 6000, "CFR1_THRESH after the commit");
  bench.write(kCtrl, kCommit);
  expect_equal(bench, bench.read(kStatus) & 0x3, kStatusArmed, "STATUS after a second commit");
}

// MUTE and RELEASE in one write are refused with no effect at all
void test_mute_release(Bench& bench) {
  bench.reset(2);
  bench.write(kGuardCtrl, kGuardEnable | (7u << 8));
  bench.guard_pulses.clear();
  bench.refused(kGuardCtrl, kGuardMute | kGuardRelease | kGuardHistStart, "MUTE and RELEASE together");
  bench.run(2);
  if (!bench.guard_pulses.empty()) {
    bench.fail("a refused GUARD_CTRL write pulsed MUTE or RELEASE");
  }
  expect_equal(bench, bench.read(kGuardCtrl), kGuardEnable | (7u << 8), "GUARD_CTRL after a refused write");
  expect_equal(bench, bench.read(kHistStatus), 0, "HIST_STATUS after a refused write");
  bench.write(kGuardCtrl, kGuardEnable | kGuardMute);
  bench.write(kGuardCtrl, kGuardEnable | kGuardRelease);
  if (bench.guard_pulses.size() != 2) {
    bench.fail(std::to_string(bench.guard_pulses.size()) + " MUTE and RELEASE pulses for two writes");
  }
}

// SAMPLE_COUNT is the index of the pair leaving the predistorter in the completing cycle of the read
void test_sample_count(Bench& bench) {
  bench.reset(2);
  bench.out_valid_on = true;
  for (int k = 0; k < 30; ++k) {
    bench.run(static_cast<int64_t>(bench.rng() % 7));
    const uint64_t before = bench.out_valid_count;
    const Access read = bench.access(false, kSampleCount, 0);
    // the count at the completing cycle adds the pairs of the setup and first access cycles
    uint64_t pairs = before;
    for (int64_t cycle = read.setup_cycle; cycle < read.complete_cycle; ++cycle) {
      pairs += (cycle % 3 != 1) ? 1 : 0;
    }
    expect_equal(bench, read.rdata, static_cast<uint32_t>(2 * pairs), "SAMPLE_COUNT");
  }
}

// a read returns the value of its first access cycle, and accesses run back to back
void test_read_cycle(Bench& bench) {
  bench.reset(2);
  for (int bit = 0; bit < kTransmitIrqs; ++bit) {
    // an event in the setup cycle is seen, one in the first access cycle is not
    set_event(bench.at(bench.epoch_cycle), bit);
    const Access seen = bench.access(false, kIrqStatus, 0);
    expect_equal(bench, seen.rdata, 1u << bit, "IRQ_STATUS with an event in the setup cycle");
    bench.write(kIrqStatus, 1u << bit);
    set_event(bench.at(bench.epoch_cycle + 1), bit);
    const Access unseen = bench.access(false, kIrqStatus, 0);
    expect_equal(bench, unseen.rdata, 0, "IRQ_STATUS with an event in the first access cycle");
    if (unseen.complete_cycle != unseen.setup_cycle + 2) {
      bench.fail("register read did not complete two cycles after its setup");
    }
    expect_equal(bench, bench.read(kIrqStatus), 1u << bit, "IRQ_STATUS read after the event");
    bench.write(kIrqStatus, 1u << bit);
  }

  // a write is seen by a read set up in the next cycle
  const Access write = bench.access(true, kGuardPeakCount, 0x1234);
  const Access read = bench.access(false, kGuardPeakCount, 0);
  if (write.slverr || read.slverr || read.setup_cycle != write.complete_cycle + 1 || read.rdata != 0x1234u) {
    bench.fail("back-to-back write and read of GUARD_PEAK_COUNT gave 0x" + Bench::hex(read.rdata));
  }
}

// LUT window reads and writes beyond the built branches or entries get PSLVERR and reach no window, while
// mapped writes are passed to the window once each; the window of this bench takes every request it gets
void test_lut_window(Bench& bench) {
  bench.reset(2);
  constexpr uint32_t kBranches = 8;
  constexpr uint32_t kEntries = 32;
  auto entry_address = [](uint32_t branch, uint32_t entry) { return kLutWindow + 0x100 * branch + 4 * entry; };

  struct Refused {
    bool write;
    uint32_t branch;
    uint32_t entry;
    const char* why;
  };
  const Refused refusals[] = {
      {false, 0, 0, "a read of the LUT window"},
      {false, kBranches - 1, kEntries - 1, "a read of the LUT window"},
      {false, 3, 17, "a read of the LUT window"},
      {false, kBranches, 0, "a read beyond the built branches"},
      {true, kBranches, 0, "a branch that is not built"},
      {true, 15, kEntries - 1, "a branch that is not built"},
      {true, 0, kEntries, "an entry beyond LUT_ENTRIES"},
      {true, kBranches - 1, 63, "an entry beyond LUT_ENTRIES"},
  };
  for (int round = 0; round < 3; ++round) {
    for (const auto& refusal : refusals) {
      const uint32_t address = entry_address(refusal.branch, refusal.entry);
      const uint32_t data = static_cast<uint32_t>(bench.rng());
      bench.lut_requests.clear();
      const Access result = bench.access(refusal.write, address, data);
      const std::string what = std::string(refusal.write ? "write to" : "read of") + " 0x" + Bench::hex(address);
      if (!result.slverr) {
        bench.fail(what + " got no PSLVERR, " + refusal.why);
      }
      if (result.rdata != 0) {
        bench.fail(what + " returned 0x" + Bench::hex(result.rdata));
      }
      if (!bench.lut_requests.empty()) {
        bench.fail(what + " reached the LUT window, " + refusal.why);
      }
    }

    // mapped writes pass, one request each, with the branch and entry of the address
    for (int k = 0; k < 8; ++k) {
      const uint32_t branch = static_cast<uint32_t>(bench.rng() % kBranches);
      const uint32_t entry = static_cast<uint32_t>(bench.rng() % kEntries);
      const uint32_t data = static_cast<uint32_t>(bench.rng());
      bench.lut_requests.clear();
      const Access result = bench.access(true, entry_address(branch, entry), data);
      const std::string what = "write to 0x" + Bench::hex(entry_address(branch, entry));
      if (result.slverr) {
        bench.fail(what + " got PSLVERR");
      }
      if (bench.lut_requests.size() != 1 || !bench.lut_requests[0].write ||
          bench.lut_requests[0].addr != ((branch << 6) | entry) || bench.lut_requests[0].wdata != data) {
        bench.fail(what + " was not passed to the LUT window once with its entry and data");
      }
    }
  }
}

const tb::Test<Bench> kTests[] = {
    {"reset_values", test_reset_values, 1, false},
    {"read_write", test_read_write, 2, false},
    {"irq_clear_same_cycle", test_irq_clear_same_cycle, 3, false},
    {"clear_same_cycle", test_clear_same_cycle, 4, false},
    {"commit_frame_edge", test_commit_frame_edge, 5, false},
    {"commit_refusals", test_commit_refusals, 6, false},
    {"mute_release", test_mute_release, 7, false},
    {"sample_count", test_sample_count, 8, false},
    {"read_cycle", test_read_cycle, 10, false},
    {"lut_window", test_lut_window, 11, false},
    {"random_init", test_read_write, 9, true},
};

}  // namespace

int main(int argc, char** argv) { return tb::run_tests(argc, argv, kTests, cases_path, "regs"); }
