#include <map>
#include <string>
#include <utility>
#include <vector>

#include "check.h"
#include "hmp_regs.h"
#include "scenarios.h"

namespace sim {
namespace {

// offsets from a withheld slot that the phase reads cover
constexpr int kBefore = 12;
constexpr int kReads = 11;

// underflows are the events: carrier 0 holds tvalid low in one slot, after a transfer in the slot before
class IrqTiming {
 public:
  explicit IrqTiming(Context& context) : bench_(context.bench), firmware_(context.firmware) {
    bench_.on_cycle = [this](int64_t cycle) {
      line_[cycle] = bench_.irq_now();
      bench_.carrier[0].suspend(withheld(cycle + 1));
    };
  }
  ~IrqTiming() {
    bench_.on_cycle = nullptr;
    bench_.carrier[0].suspend(false);
  }

  // first slot with cadence value 0 at or after the cycle
  static int64_t slot_from(int64_t cycle) { return (cycle + 4) / 5 * 5; }

  void withhold(int64_t slot) { withheld_.push_back({slot - 2, slot}); }

  uint32_t read_status() {
    ApbResult result = firmware_.access(false, HMP_IRQ_STATUS);
    checks().expect(!result.slverr, "irq_timing", "read of IRQ_STATUS got PSLVERR");
    status_[result.setup_cycle + 1] = result.rdata;
    return result.rdata;
  }

  int64_t write_enable(uint32_t value) {
    ApbResult result = firmware_.access(true, HMP_IRQ_ENABLE, value);
    checks().expect(!result.slverr, "irq_timing", format("IRQ_ENABLE write of 0x%03x got PSLVERR", value));
    enable_.push_back({result.setup_cycle + 3, value});
    firmware_.irq_enable = value;
    return result.setup_cycle;
  }

  int64_t clear(uint32_t bits) {
    ApbResult result = firmware_.access(true, HMP_IRQ_STATUS, bits);
    checks().expect(!result.slverr, "irq_timing", format("IRQ_STATUS write of 0x%03x got PSLVERR", bits));
    return result.setup_cycle;
  }

  // a write or read whose setup phase is exactly the given cycle
  void run_to_setup(int64_t setup) {
    checks().expect(bench_.cycle() < setup, "irq_timing",
                    format("setup phase wanted in cycle %lld, already in cycle %lld", static_cast<long long>(setup),
                           static_cast<long long>(bench_.cycle())));
    bench_.run_until_cycle(setup - 1);
  }

  bool line(int64_t cycle) const {
    auto found = line_.find(cycle);
    return found != line_.end() && found->second;
  }

  std::string trace(int64_t first, int64_t last) const {
    std::string text;
    for (int64_t cycle = first; cycle <= last; cycle++) text += line(cycle) ? '1' : '0';
    return text;
  }

  // irq in the cycles from first on against the expected levels, one character a cycle
  void expect_line(const std::string& stimulus, int64_t first, const std::string& expected) {
    int64_t last = first + static_cast<int64_t>(expected.size()) - 1;
    std::string seen = trace(first, last);
    checks().expect(seen == expected, "irq_timing",
                    format("%s: irq in cycles %lld to %lld expected %s, seen %s", stimulus.c_str(),
                           static_cast<long long>(first), static_cast<long long>(last), expected.c_str(),
                           seen.c_str()));
  }

  uint32_t enable_at(int64_t cycle) const {
    uint32_t value = 0;
    for (const auto& [from, written] : enable_) {
      if (from <= cycle) value = written;
    }
    return value;
  }

  // every read of IRQ_STATUS against irq in its first access cycle
  void check_reads() {
    for (const auto& [cycle, value] : status_) {
      bool expected = (value & enable_at(cycle)) != 0;
      checks().expect(line(cycle) == expected, "irq_timing",
                      format("read of IRQ_STATUS with first access cycle %lld returned 0x%03x with IRQ_ENABLE 0x%03x, "
                             "irq expected %d, seen %d",
                             static_cast<long long>(cycle), value, enable_at(cycle), expected, line(cycle)));
    }
  }

 private:
  bool withheld(int64_t cycle) const {
    for (const auto& [first, last] : withheld_) {
      if (cycle >= first && cycle <= last) return true;
    }
    return false;
  }

  Bench& bench_;
  Firmware& firmware_;
  std::map<int64_t, bool> line_;
  std::map<int64_t, uint32_t> status_;
  std::vector<std::pair<int64_t, uint32_t>> enable_;
  std::vector<std::pair<int64_t, int64_t>> withheld_;
};

std::string low_then_high(int low, int high) { return std::string(low, '0') + std::string(high, '1'); }
std::string high_then_low(int high, int low) { return std::string(high, '1') + std::string(low, '0'); }

void irq_timing(Context& context) {
  Bench& bench = context.bench;
  Firmware& firmware = context.firmware;
  bench.reset(8);
  firmware.check_identity(context.options.params_text);
  IrqTiming test(context);

  // carrier 0 alone at a low constant level, so only UNDERFLOW can be set
  std::uniform_int_distribution<int32_t> level(-2000, 2000);
  hmp::Iq sample{level(context.random), level(context.random)};
  bench.carrier[0].set_source(std::vector<hmp::Iq>(16, sample));
  bench.carrier[0].set_gaps(0.0, 0);
  firmware.set_carrier_enable(1);
  firmware.commit();
  firmware.wait_commit();
  test.write_enable(HMP_IRQ_UNDERFLOW);
  bench.run(20);
  uint32_t status = test.read_status();
  checks().expect(status == 0, "irq_timing", format("IRQ_STATUS 0x%03x before any underflow, expected 0", status));

  // an event in three read phases, so the reads see IRQ_STATUS at every offset from the slot
  std::map<int, uint32_t> status_at;
  std::map<int, bool> line_at;
  std::vector<int64_t> slots;
  for (int phase = 0; phase < 3; phase++) {
    int64_t slot = IrqTiming::slot_from(bench.cycle() + kBefore + 10);
    slots.push_back(slot);
    test.withhold(slot);
    test.run_to_setup(slot - kBefore + phase - 1);
    for (int read = 0; read < kReads; read++) {
      int64_t cycle = bench.cycle() + 2;
      uint32_t value = test.read_status() & HMP_IRQ_UNDERFLOW;
      int offset = static_cast<int>(cycle - slot);
      if (status_at.count(offset)) {
        checks().expect(status_at[offset] == value, "irq_timing",
                        format("IRQ_STATUS.UNDERFLOW at offset %d from a withheld slot differs between events", offset));
      }
      status_at[offset] = value;
    }
    for (int64_t cycle = slot - kBefore; cycle <= bench.cycle(); cycle++) {
      int offset = static_cast<int>(cycle - slot);
      if (line_at.count(offset)) {
        checks().expect(line_at[offset] == test.line(cycle), "irq_timing",
                        format("irq at offset %d from a withheld slot differs between events", offset));
      }
      line_at[offset] = test.line(cycle);
    }

    // write-one-to-clear with no event near it
    bench.run(3);
    int64_t setup = test.clear(HMP_IRQ_UNDERFLOW);
    bench.run(8);
    test.expect_line(format("UNDERFLOW set and enabled, W1C of UNDERFLOW with setup phase in cycle %lld",
                            static_cast<long long>(setup)),
                     setup - 1, high_then_low(4, 8));
    status = test.read_status();
    checks().expect(status == 0, "irq_timing", format("IRQ_STATUS 0x%03x after the W1C, expected 0", status));
    uint32_t count = firmware.read(HMP_UNDERFLOW0);
    checks().expect(count == static_cast<uint32_t>(phase + 1) && bench.expected_underflow[0] == count, "irq_timing",
                    format("UNDERFLOW0 reads %u after %d withheld slots (the harness counted %llu)", count, phase + 1,
                           static_cast<unsigned long long>(bench.expected_underflow[0])));
  }

  // the first offset at which the reads see the bit, and irq from exactly that cycle
  int first_set = 1 << 30;
  for (const auto& [offset, value] : status_at) {
    if (value && offset < first_set) first_set = offset;
  }
  bool covered = true;
  for (int offset = -kBefore; offset < 3 * kReads - kBefore; offset++) covered &= status_at.count(offset) != 0;
  checks().expect(covered, "irq_timing", "the three read phases left an offset without a read");
  if (!checks().expect(first_set >= 1 && first_set < 3 * kReads - kBefore, "irq_timing",
                       format("IRQ_STATUS.UNDERFLOW first seen at offset %d from the withheld slot", first_set))) {
    test.check_reads();
    return;
  }
  bool monotonic = true;
  for (const auto& [offset, value] : status_at) monotonic &= (value != 0) == (offset >= first_set);
  checks().expect(monotonic, "irq_timing", "IRQ_STATUS.UNDERFLOW does not stay set after it was first seen");
  checks().note(format("underflow in the slot of cycle t: IRQ_STATUS.UNDERFLOW set from cycle t + %d", first_set));
  for (int64_t slot : slots) {
    test.expect_line(format("slot in cycle %lld withheld, UNDERFLOW enabled, set from cycle %lld",
                            static_cast<long long>(slot), static_cast<long long>(slot + first_set)),
                     slot - 4, low_then_high(4 + first_set, 6));
  }

  // IRQ_ENABLE off, other bits only, and on again while the bit is set
  int64_t slot = IrqTiming::slot_from(bench.cycle() + 10);
  test.withhold(slot);
  bench.run_until_cycle(slot + first_set + 10);
  status = test.read_status();
  checks().expect(status == HMP_IRQ_UNDERFLOW, "irq_timing",
                  format("IRQ_STATUS 0x%03x after a withheld slot, expected UNDERFLOW alone", status));
  int64_t setup = test.write_enable(0);
  bench.run(8);
  test.expect_line(format("UNDERFLOW set, IRQ_ENABLE written 0 with setup phase in cycle %lld",
                          static_cast<long long>(setup)),
                   setup - 1, high_then_low(4, 8));
  setup = test.write_enable(0x3FFu & ~HMP_IRQ_UNDERFLOW);
  bench.run(8);
  test.expect_line(format("UNDERFLOW set, IRQ_ENABLE written 0x3fd with setup phase in cycle %lld",
                          static_cast<long long>(setup)),
                   setup - 1, std::string(12, '0'));
  setup = test.write_enable(HMP_IRQ_UNDERFLOW);
  bench.run(8);
  test.expect_line(format("UNDERFLOW set, IRQ_ENABLE written UNDERFLOW with setup phase in cycle %lld",
                          static_cast<long long>(setup)),
                   setup - 1, low_then_high(4, 8));
  setup = test.clear(HMP_IRQ_COMMIT_DONE);
  bench.run(8);
  test.expect_line(format("UNDERFLOW set and enabled, W1C of COMMIT_DONE alone with setup phase in cycle %lld",
                          static_cast<long long>(setup)),
                   setup - 1, std::string(12, '1'));
  status = test.read_status();
  checks().expect(status == HMP_IRQ_UNDERFLOW, "irq_timing",
                  format("IRQ_STATUS 0x%03x after a W1C of COMMIT_DONE, expected UNDERFLOW", status));

  // W1C taking effect one edge before, on, and one edge after the edge that sets the bit again
  for (int shift = -1; shift <= 1; shift++) {
    slot = IrqTiming::slot_from(bench.cycle() + 12);
    int64_t set_edge = slot + first_set - 1;
    test.withhold(slot);
    setup = set_edge + shift - 2;
    test.run_to_setup(setup);
    test.clear(HMP_IRQ_UNDERFLOW);
    bench.run(8);
    std::string expected;
    if (shift < 0) {
      expected = "111101111111";
    } else if (shift == 0) {
      expected = std::string(12, '1');
    } else {
      expected = high_then_low(4, 8);
    }
    test.expect_line(format("UNDERFLOW set and enabled, W1C of UNDERFLOW completing in cycle %lld, withheld slot %lld "
                            "sets the bit at the edge ending cycle %lld",
                            static_cast<long long>(setup + 2), static_cast<long long>(slot),
                            static_cast<long long>(set_edge)),
                     setup - 1, expected);
    status = test.read_status();
    bool set = shift <= 0;
    checks().expect(((status & HMP_IRQ_UNDERFLOW) != 0) == set, "irq_timing",
                    format("IRQ_STATUS 0x%03x after a W1C %d cycle(s) from the set edge, UNDERFLOW expected %s", status,
                           shift, set ? "set" : "clear"));
    if (!set) {
      slot = IrqTiming::slot_from(bench.cycle() + 10);
      test.withhold(slot);
      bench.run_until_cycle(slot + first_set + 4);
    }
  }

  test.check_reads();
  uint32_t count = firmware.read(HMP_UNDERFLOW0);
  checks().expect(count == bench.expected_underflow[0], "irq_timing",
                  format("UNDERFLOW0 reads %u, the harness withheld %llu slots", count,
                         static_cast<unsigned long long>(bench.expected_underflow[0])));
}

ScenarioRegistration registration("irq_timing", irq_timing);

}  // namespace
}  // namespace sim
