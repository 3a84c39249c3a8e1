#include <algorithm>
#include <array>
#include <cmath>
#include <map>
#include <random>

#include <Eigen/Dense>

#include "adapt.h"
#include "check.h"
#include "hmp_basis_ref.h"
#include "hmp_regs.h"
#include "hmp_stimulus.h"
#include "signals.h"
#include "scenarios.h"

namespace sim {
namespace {

constexpr uint32_t kMuHalf = 0x4000;
constexpr uint32_t kMuQuarter = 0x2000;
constexpr int32_t kOne = 1 << HMP_COEF_FRAC;
constexpr int64_t kRunWatchdog = 1500000;
constexpr int64_t kBuildWatchdog = 20000;
constexpr int kWindowWaits = 9;
constexpr int64_t kVectorInitCycles = 96;
constexpr uint32_t kSolveDefault = 0x10E;

// carrier amplitude of full_range_envelope, which puts R just below 2^13 with room for the envelope ripple
constexpr double kFullRangeAmplitude = 8000.0;

// 64 cycles for the phase to stop, then the handshake
constexpr int64_t kAbortCycles = 64;
constexpr int64_t kAbortIrqCycles = kAbortCycles + 8;

// default build budgets
constexpr uint32_t kBudgetCapture = 2048;
constexpr uint32_t kBudgetAlign = 60000;
constexpr uint32_t kBudgetAccum = 600000;
constexpr uint32_t kBudgetSolve = 40000;
constexpr uint32_t kBudgetBuild = 4000;
constexpr uint32_t kBudgetSequencing = 2000;
constexpr uint32_t kBudgetIteration = 768000;

// allowance on SETTLE and on the capture length plus OBS_DELAY
constexpr uint32_t kHandshake = 32;

const char* reason_name(uint32_t code) {
  static const char* const names[] = {"NONE",         "SATURATED",  "SILENT", "RESTART_LIMIT", "ALIGN_RANGE", "PIVOT",
                                      "GAIN_BOUND",   "GUARD",      "ABORTED", "LUT_OVERFLOW", "COEF_RANGE"};
  return code < 11 ? names[code] : "unknown";
}

const char* phase_name(uint32_t phase) {
  static const char* const names[] = {"IDLE", "WAIT", "CAPTURE", "ALIGN", "ACCUM", "SOLVE", "BUILD", "SWAP"};
  return phase < 8 ? names[phase] : "unknown";
}

int coefficient_count(const Context& context) { return 8 * context.params.mem_depth; }

CoefVector identity_vector(const Context& context) {
  CoefVector vector(static_cast<size_t>(coefficient_count(context)));
  vector[0].i = kOne;
  return vector;
}

int32_t fixed(double value) { return static_cast<int32_t>(std::lround(value * kOne)); }

std::string vector_difference(const CoefVector& seen, const CoefVector& expected) {
  if (seen.size() != expected.size()) {
    return format("%zu coefficients read, %zu expected", seen.size(), expected.size());
  }
  for (size_t index = 0; index < seen.size(); index++) {
    if (seen[index] != expected[index]) {
      return format("coefficient %zu reads (%d, %d), expected (%d, %d)", index, seen[index].i, seen[index].q,
                    expected[index].i, expected[index].q);
    }
  }
  return "";
}

bool expect_vector(const CoefVector& seen, const CoefVector& expected, const std::string& board,
                   const std::string& what) {
  std::string difference = vector_difference(seen, expected);
  return checks().expect(difference.empty(), board, what + ": " + difference);
}

// window accesses may wait up to 8 cycles
ApbResult window_access(Context& context, bool write, uint32_t address, uint32_t data = 0, uint32_t strobe = 0xF) {
  ApbResult result = context.bench.apb(write, address, data, strobe);
  checks().expect(result.waits <= kWindowWaits, "window",
                  format("%s of 0x%04x took %d wait states, the limit is %d", write ? "write" : "read", address,
                         result.waits, kWindowWaits));
  return result;
}

bool window_free(Context& context, uint32_t address, const std::string& when) {
  ApbResult result = window_access(context, false, address);
  return checks().expect(!result.slverr, "window", format("%s: read of 0x%04x got PSLVERR", when.c_str(), address));
}

bool window_refused(Context& context, bool write, uint32_t address, const std::string& when) {
  ApbResult result = window_access(context, write, address, 0x5A5A5A5Au);
  bool ok = checks().expect(result.slverr, "pslverr",
                            format("%s: %s of 0x%04x was accepted, expected PSLVERR", when.c_str(),
                                   write ? "write" : "read", address));
  if (!write) {
    checks().expect(result.rdata == 0, "apb",
                    format("%s: refused read of 0x%04x returned 0x%08x", when.c_str(), address, result.rdata));
  }
  return ok;
}

// one word of every window
std::vector<uint32_t> window_words(const Context& context) {
  uint32_t last = static_cast<uint32_t>(context.params.capture_len - 1);
  uint32_t top = static_cast<uint32_t>(coefficient_count(context) - 1);
  return {HMP_REF_CAPTURE(0),     HMP_REF_CAPTURE(last),       HMP_OBS_CAPTURE(0),          HMP_OBS_CAPTURE(last),
          HMP_GRAM_WORD(0, 0),    HMP_GRAM_WORD(1, 528),       HMP_GRAM_WORD(2, 560),       HMP_COEF(HMP_VEC_CUR, 0, 0),
          HMP_COEF(HMP_VEC_NEW, top, 1), HMP_COEF(HMP_VEC_LS, 0, 0)};
}

void expect_windows_free(Context& context, const std::string& when) {
  for (uint32_t address : window_words(context)) window_free(context, address, when);
}

uint32_t phase_now(Context& context) { return HMP_ADAPT_PHASE(context.firmware.read(HMP_ADAPT_STATUS)); }

void expect_idle(Context& context, const std::string& what) {
  uint32_t status = context.firmware.read(HMP_STATUS);
  checks().expect((status & (HMP_STATUS_ADAPT_BUSY | HMP_STATUS_BUILD_BUSY)) == 0, "adapt_status",
                  format("%s: STATUS 0x%08x still shows ADAPT_BUSY or BUILD_BUSY", what.c_str(), status));
  uint32_t phase = phase_now(context);
  checks().expect(phase == HMP_PHASE_IDLE, "adapt_status",
                  format("%s: ADAPT_STATUS.PHASE %u (%s), expected IDLE", what.c_str(), phase, phase_name(phase)));
  expect_windows_free(context, what);
}

// state a reject must keep
struct Kept {
  CoefVector current;
  uint32_t swap_ts = 0;
  bool stale = false;
};

Kept keep(Context& context, Adapt& adapt) {
  Kept kept;
  kept.current = adapt.read_coef(HMP_VEC_CUR);
  kept.swap_ts = context.firmware.read(HMP_SWAP_TS);
  kept.stale = (context.firmware.read(HMP_STATUS) & HMP_STATUS_LUT_STALE) != 0;
  return kept;
}

// firmware shadow tracking after a rejected build
void shadow_stale(Context& context) {
  context.firmware.lut_stale = true;
  for (auto& branch : context.firmware.lut_written) std::fill(branch.begin(), branch.end(), false);
}

void expect_reason(const RunEnd& end, uint32_t reason, const std::string& what) {
  checks().expect(!end.timeout, "adapt_end", what + ": no ADAPT_DONE or ADAPT_REJECT before the watchdog");
  checks().expect(end.rejected && !end.done, "adapt_end",
                  format("%s: ended with ADAPT_DONE %d and ADAPT_REJECT %d, expected a reject", what.c_str(), end.done,
                         end.rejected));
  checks().expect(end.reason == reason, "reject_reason",
                  format("%s: LAST_REJECT %u (%s), expected %u (%s)", what.c_str(), end.reason,
                         reason_name(end.reason), reason, reason_name(reason)));
}

// rejected update
void expect_reject(Context& context, Adapt& adapt, const RunEnd& end, uint32_t reason, const Kept& before,
                   bool during_build, const std::string& what) {
  expect_reason(end, reason, what);
  checks().expect(end.swaps == 0, "lut_mirror",
                  format("%s: %d swap(s) on the LUT build port for a rejected update", what.c_str(), end.swaps));
  expect_idle(context, what);
  expect_vector(adapt.read_coef(HMP_VEC_CUR), before.current, "c_cur", what + ", c_cur after the reject");
  uint32_t stamp = context.firmware.read(HMP_SWAP_TS);
  checks().expect(stamp == before.swap_ts, "swap_ts",
                  format("%s: SWAP_TS moved from %u to %u without an accepted update", what.c_str(), before.swap_ts,
                         stamp));
  bool stale = (context.firmware.read(HMP_STATUS) & HMP_STATUS_LUT_STALE) != 0;
  bool expected = during_build || before.stale;
  checks().expect(stale == expected, "lut_stale",
                  format("%s: LUT_STALE %d after a reject %s the build, expected %d", what.c_str(), stale,
                         during_build ? "during" : "outside", expected));
  if (during_build) shadow_stale(context);
}

// accepted update
void expect_accepted(Context& context, Adapt& adapt, const Kept& before, const std::string& what) {
  CoefVector current = adapt.read_coef(HMP_VEC_CUR);
  CoefVector candidate = adapt.read_coef(HMP_VEC_NEW);
  expect_vector(current, candidate, "c_cur", what + ", c_cur against c_new after the swap");
  adapt.check_lut(current);
  uint32_t stamp = context.firmware.read(HMP_SWAP_TS);
  checks().expect(stamp != before.swap_ts, "swap_ts", format("%s: SWAP_TS still %u after a swap", what.c_str(), stamp));
  uint32_t status = context.firmware.read(HMP_STATUS);
  checks().expect((status & HMP_STATUS_LUT_STALE) == 0 && (status & HMP_STATUS_LUT_ACTIVE_VALID) != 0, "lut_stale",
                  format("%s: STATUS 0x%08x after a passing build, expected LUT_STALE clear and LUT_ACTIVE_VALID set",
                         what.c_str(), status));
}

// a run that rejects after the grant of its first iteration, which stands with its swap
void expect_reject_after_grant(Context& context, Adapt& adapt, const RunEnd& end, uint32_t reason, const Kept& before,
                               const std::string& what) {
  expect_reason(end, reason, what);
  checks().expect(end.iterations == 1 && end.swaps == 1, "adapt_end",
                  format("%s: %d iteration(s) accepted and %d swap(s), expected 1 and 1", what.c_str(), end.iterations,
                         end.swaps));
  expect_idle(context, what);
  expect_accepted(context, adapt, before, what);
}

// abort and its reject
RunEnd abort_and_check(Context& context, Adapt& adapt, const Kept& before, bool during_build,
                       const std::string& what) {
  Bench& bench = context.bench;
  RunEnd end;
  context.firmware.clear_irq(HMP_IRQ_ADAPT_REJECT | HMP_IRQ_ADAPT_DONE);
  if (!checks().expect(adapt.abort(), "abort", what + ": DPD_CTRL.ABORT got PSLVERR")) {
    end = adapt.wait_end(kRunWatchdog);
    return end;
  }
  int64_t written = bench.cycle();
  int64_t seen = -1;
  while (bench.cycle() - written <= 4 * kAbortIrqCycles) {
    ApbResult result = bench.apb(false, HMP_IRQ_STATUS, 0);
    if (result.rdata & HMP_IRQ_ADAPT_REJECT) {
      seen = result.complete_cycle;
      break;
    }
  }
  checks().expect(seen >= 0 && seen - written <= kAbortIrqCycles + 2, "abort",
                  format("%s: ADAPT_REJECT %s %lld cycles after the ABORT write, the bound is %lld", what.c_str(),
                         seen >= 0 ? "seen" : "not seen",
                         static_cast<long long>((seen >= 0 ? seen : bench.cycle()) - written),
                         static_cast<long long>(kAbortIrqCycles)));
  end = adapt.wait_end(kRunWatchdog);
  expect_reject(context, adapt, end, HMP_REJECT_ABORTED, before, during_build, what);
  return end;
}

bool start_run(Adapt& adapt, int iterations, uint32_t mu, const std::string& what) {
  return checks().expect(adapt.start_adapt(iterations, mu), "adapt_start",
                         format("%s: DPD_CTRL.ADAPT with ITER_COUNT %d got PSLVERR", what.c_str(), iterations));
}

// Back-to-back reads, because the build and swap phases can be shorter than the poll interval of the
// adaptation layer.
bool reach_phase(Context& context, uint32_t phase, const std::string& what) {
  int64_t start = context.bench.cycle();
  uint32_t seen = HMP_PHASE_IDLE;
  bool left_idle = false;
  while (context.bench.cycle() - start <= kRunWatchdog) {
    seen = HMP_ADAPT_PHASE(context.bench.apb(false, HMP_ADAPT_STATUS, 0).rdata);
    if (seen == phase) return true;
    left_idle |= seen != HMP_PHASE_IDLE;
    if (left_idle && seen == HMP_PHASE_IDLE) break;
  }
  checks().miss("adapt_phase", format("%s: ADAPT_STATUS.PHASE never read %s (last read %s)", what.c_str(),
                                      phase_name(phase), phase_name(seen)));
  return false;
}

// first and last cycle each phase was read
struct Timeline {
  std::array<int64_t, 8> first;
  std::array<int64_t, 8> last;
  int64_t start = 0;
  RunEnd end;
};

Timeline polled_run(Context& context, Adapt& adapt, int iterations, uint32_t mu, const std::string& what) {
  Timeline timeline;
  timeline.first.fill(-1);
  timeline.last.fill(-1);
  if (!start_run(adapt, iterations, mu, what)) return timeline;
  timeline.start = context.bench.cycle();
  for (;;) {
    ApbResult result = context.bench.apb(false, HMP_ADAPT_STATUS, 0);
    uint32_t phase = HMP_ADAPT_PHASE(result.rdata);
    if (phase == HMP_PHASE_IDLE) break;
    if (timeline.first[phase] < 0) timeline.first[phase] = result.complete_cycle;
    timeline.last[phase] = result.complete_cycle;
    if (result.complete_cycle - timeline.start > kRunWatchdog) break;
  }
  timeline.end = adapt.wait_end(4000);
  return timeline;
}

// until the ramp down is over
void wait_muted(Context& context, const std::string& what) {
  int64_t start = context.bench.cycle();
  while (!context.bench.pa_mute_now()) {
    if (context.bench.cycle() - start > 100000) {
      checks().miss("pa_mute", what + ": pa_mute not high 100000 cycles after the mute");
      return;
    }
    context.bench.step();
  }
}

void wait_unity(Context& context, const std::string& what) {
  int64_t start = context.bench.cycle();
  while (!(context.firmware.read(HMP_GUARD_STATUS) & HMP_GUARD_STATUS_UNITY)) {
    if (context.bench.cycle() - start > 100000) {
      checks().miss("guard_status", what + ": GUARD_STATUS.UNITY not back 100000 cycles after RELEASE");
      return;
    }
  }
}

uint64_t sample_at(const Context& context, int64_t cycle) { return 2 * context.bench.act.beats_before(cycle); }

// RELEASE once the ramp to mute is over, then the ramp up
void release_guard(Context& context, const std::string& what) {
  wait_muted(context, what);
  context.firmware.guard_action(GuardAction::kRelease);
  wait_unity(context, what);
}

// the guard enabled with its reset limits, which never trip
void enable_open_guard(Context& context, uint32_t ramp_step) {
  hmp::GuardLimits open;
  context.firmware.set_guard_limits(open, ramp_step);
  context.firmware.guard_action(GuardAction::kEnable);
}

// reference capture against v at CAPTURE_TS, which the tap shows at unity G_out
void expect_reference(Context& context, uint32_t stamp, const std::string& what) {
  const std::vector<hmp::Iq>& stream = context.bench.act.samples;
  uint32_t length = static_cast<uint32_t>(context.params.capture_len);
  const uint32_t picks[] = {0, 1, 2, 3, 4, 5, 6, 7, length / 2, length / 2 + 1, length - 2, length - 1};
  uint64_t wrong = 0;
  std::string first;
  for (uint32_t index : picks) {
    ApbResult result = window_access(context, false, HMP_REF_CAPTURE(index));
    uint64_t position = static_cast<uint64_t>(stamp) + index;
    if (result.slverr || position >= stream.size()) {
      wrong++;
      continue;
    }
    hmp::Iq seen{static_cast<int16_t>(result.rdata & 0xFFFFu), static_cast<int16_t>(result.rdata >> 16)};
    if (seen != stream[position]) {
      if (first.empty()) {
        first = format(", sample %u reads (%d, %d), v[%llu] is (%d, %d)", index, seen.i, seen.q,
                       static_cast<unsigned long long>(position), stream[position].i, stream[position].q);
      }
      wrong++;
    }
  }
  checks().expect(wrong == 0, "capture_ts",
                  format("%s: %llu of %zu reference capture samples differ from v at CAPTURE_TS %u%s", what.c_str(),
                         static_cast<unsigned long long>(wrong), sizeof(picks) / sizeof(picks[0]), stamp,
                         first.c_str()));
}

std::vector<hmp::Iq> tone(double amplitude, int period, size_t length) {
  length = (length + static_cast<size_t>(period) - 1) / static_cast<size_t>(period) * static_cast<size_t>(period);
  std::vector<hmp::Iq> out(length);
  for (size_t index = 0; index < length; index++) {
    double angle = 2.0 * M_PI * static_cast<double>(index % static_cast<size_t>(period)) / period;
    out[index].i = static_cast<int32_t>(std::lround(amplitude * std::cos(angle)));
    out[index].q = static_cast<int32_t>(std::lround(amplitude * std::sin(angle)));
  }
  return out;
}

// Envelope held at its peak except for short dips at random spacing, which give the envelope correlation of the
// alignment one peak, and a frequency that wanders at random by about 1 MHz rms. A tone would give no peak, and the
// complex gain would absorb whatever lag the search found.
std::vector<hmp::Iq> dipped_envelope(double amplitude, uint64_t seed, size_t length) {
  std::mt19937_64 random(seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_int_distribution<size_t> spacing(30, 70);
  const double pole = 0.99;
  const double spread = (1.0 - pole) / std::sqrt(1.0 - pole * pole);
  const double deviation = 2.0 * M_PI * 1.0e6 / hmp::kCarrierRate;
  const size_t dip_width = 6;
  const double dip_depth = 0.5;
  std::vector<hmp::Iq> out(length);
  double state = 0.0;
  double angle = 0.0;
  size_t next_dip = spacing(random);
  for (size_t index = 0; index < length; index++) {
    state = pole * state + (1.0 - pole) * normal(random);
    angle = std::fmod(angle + deviation * state / spread, 2.0 * M_PI);
    double level = 1.0;
    if (index >= next_dip) {
      size_t step = index - next_dip;
      level -= dip_depth * 0.5 * (1.0 - std::cos(2.0 * M_PI * static_cast<double>(step) / dip_width));
      if (step == dip_width) next_dip = index + spacing(random);
    }
    out[index].i = static_cast<int32_t>(std::lround(amplitude * level * std::cos(angle)));
    out[index].q = static_cast<int32_t>(std::lround(amplitude * level * std::sin(angle)));
  }
  return out;
}

// identity LUT over APB, so that only the BUILD tests depend on BUILD
AdaptSetup base_setup() {
  AdaptSetup setup;
  setup.identity = AdaptSetup::Identity::kApb;
  return setup;
}

// a tone without DC offset, whose orders are collinear, so the solve rejects with PIVOT
AdaptSetup tone_setup() {
  AdaptSetup setup = base_setup();
  setup.papr_db = 40.0;
  setup.obs.dc_offset = 0.0;
  return setup;
}

bool default_build(const Context& context, const std::string& what) {
  const hmp::Params& params = context.params;
  bool ok = params.mem_depth == 4 && params.lut_entries == 32 && params.capture_len == 4096;
  return checks().expect(ok, "options", what + " holds the budgets of the default build and needs that build");
}

// reset values
struct ResetValue {
  uint32_t address;
  uint32_t value;
};

const ResetValue kAdaptResetValues[] = {
    {HMP_STATUS, 0x4},           {HMP_IRQ_STATUS, 0},      {HMP_CAPTURE_TS, 0},    {HMP_RESTART_COUNT, 0},
    {HMP_DPD_CTRL, 0},           {HMP_DPD_STATUS, 0x1},    {HMP_ADAPT_STATUS, 0},  {HMP_OBS_DELAY, 0},
    {HMP_SETTLE, 0x400},         {HMP_RESTART_LIMIT, 4},   {HMP_SOLVE_CTRL, kSolveDefault}, {HMP_GAIN_BOUND, 0x8000},
    {HMP_OBS_CTRL, 0x110},       {HMP_SAT_LIMIT, 8},       {HMP_SILENT_LIMIT, 0x10000}, {HMP_CAPTURE_POWER, 0},
    {HMP_CAPTURE_PEAK, 0},       {HMP_CAPTURE_SAT, 0},     {HMP_ALIGN_DELAY, 0},   {HMP_ALIGN_GAIN, 0},
    {HMP_ALIGN_RANGE, 0},        {HMP_PRESCALE, 0},        {HMP_CYCLES_WAIT, 0},   {HMP_CYCLES_CAPTURE, 0},
    {HMP_CYCLES_ALIGN, 0},       {HMP_CYCLES_ACCUM, 0},    {HMP_CYCLES_SOLVE, 0},  {HMP_CYCLES_BUILD, 0},
    {HMP_CYCLES_ITER, 0},
};

// field masks
const ResetValue kAdaptMasks[] = {
    {HMP_OBS_DELAY, 0xFFE},        {HMP_SETTLE, 0xFFFFF},     {HMP_RESTART_LIMIT, 0xFF}, {HMP_SOLVE_CTRL, 0x71F},
    {HMP_GAIN_BOUND, 0x3FFFF},     {HMP_OBS_CTRL, 0x11F},     {HMP_SAT_LIMIT, 0xFFFF},   {HMP_SILENT_LIMIT, 0xFFFFFFF},
};

// coefficient vector
CoefVector read_vector(Context& context, uint32_t vector, const std::string& what) {
  CoefVector values(static_cast<size_t>(coefficient_count(context)));
  for (size_t index = 0; index < values.size(); index++) {
    for (uint32_t part = 0; part < 2; part++) {
      ApbResult result = window_access(context, false, HMP_COEF(vector, index, part));
      checks().expect(!result.slverr, "window",
                      format("%s: read of coefficient %zu of vector %u got PSLVERR", what.c_str(), index, vector));
      (part == 0 ? values[index].i : values[index].q) = static_cast<int32_t>(result.rdata);
    }
  }
  return values;
}

void expect_reset_registers(Context& context, const std::string& when) {
  for (const auto& entry : kAdaptResetValues) {
    uint32_t value = context.firmware.read(entry.address);
    checks().expect(value == entry.value, "reset",
                    format("%s: 0x%04x reads 0x%08x, expected 0x%08x", when.c_str(), entry.address, value,
                           entry.value));
  }
}

void expect_reset_state(Context& context, const std::string& when) {
  expect_reset_registers(context, when);
  CoefVector zero(static_cast<size_t>(coefficient_count(context)));
  expect_vector(read_vector(context, HMP_VEC_CUR, when), identity_vector(context), "reset", when + ", c_cur");
  expect_vector(read_vector(context, HMP_VEC_NEW, when), identity_vector(context), "reset", when + ", c_new");
  expect_vector(read_vector(context, HMP_VEC_LS, when), zero, "reset", when + ", c_ls");

  // vectors in the Gram window
  const uint32_t words[] = {560, 561, 560 + 32, 560 + 64};
  const uint32_t expected[] = {static_cast<uint32_t>(kOne), 0, static_cast<uint32_t>(kOne), 0};
  for (int index = 0; index < 4; index++) {
    ApbResult result = window_access(context, false, HMP_GRAM_WORD(0, words[index]));
    checks().expect(!result.slverr && result.rdata == expected[index], "reset",
                    format("%s: Gram word %u slice 0 reads 0x%08x%s, expected 0x%08x", when.c_str(), words[index],
                           result.rdata, result.slverr ? " with PSLVERR" : "", expected[index]));
  }
}

bool wait_build_idle(Context& context, const std::string& what) {
  int64_t start = context.bench.cycle();
  while (context.firmware.read(HMP_STATUS) & HMP_STATUS_BUILD_BUSY) {
    if (context.bench.cycle() - start > kBuildWatchdog) {
      checks().miss("build", what + ": BUILD_BUSY still set after the watchdog");
      return false;
    }
  }
  return true;
}

void identity_build(Context& context, const std::string& what) {
  Firmware& firmware = context.firmware;
  ApbResult result = firmware.access(true, HMP_DPD_CTRL, HMP_DPD_BUILD);
  checks().expect(!result.slverr, "build",
                  format("%s: BUILD written in cycle %lld got PSLVERR", what.c_str(),
                         static_cast<long long>(result.complete_cycle)));
  wait_build_idle(context, what);
  uint32_t dpd = firmware.read(HMP_DPD_STATUS);
  checks().expect((dpd & 0xF3u) == HMP_DPD_STATUS_ACTIVE_VALID, "build",
                  format("%s: DPD_STATUS 0x%08x, expected ACTIVE_VALID only", what.c_str(), dpd));
  uint32_t irq = firmware.read(HMP_IRQ_STATUS);
  checks().expect((irq & (HMP_IRQ_SWAP_DONE | HMP_IRQ_ADAPT_REJECT | HMP_IRQ_ADAPT_DONE)) == HMP_IRQ_SWAP_DONE, "irq",
                  format("%s: IRQ_STATUS 0x%08x, expected SWAP_DONE alone of the adaptation bits", what.c_str(), irq));
  expect_vector(read_vector(context, HMP_VEC_CUR, what), identity_vector(context), "c_cur", what + ", c_cur");
}

// settings and LUT window while busy
void refuse_settings(Context& context, const std::string& when) {
  const uint32_t settings[] = {HMP_OBS_DELAY,  HMP_SETTLE,   HMP_RESTART_LIMIT, HMP_SOLVE_CTRL,
                               HMP_GAIN_BOUND, HMP_OBS_CTRL, HMP_SAT_LIMIT,     HMP_SILENT_LIMIT};
  for (uint32_t address : settings) {
    uint32_t value = context.firmware.read(address);
    context.firmware.write_refused(address, value ^ 0x6u, when + ": setting written during a run or build");
    uint32_t after = context.firmware.read(address);
    checks().expect(after == value, "side_effect",
                    format("%s: 0x%04x reads 0x%08x after a refused write, before 0x%08x", when.c_str(), address,
                           after, value));
  }
  context.firmware.write_refused(HMP_LUT_ENTRY(1, 1), HMP_IQ(100, -100), when + ": LUT window write");
}

// reset state, after a clean reset and one in mid-run
void adapt_reset(Context& context) {
  Bench& bench = context.bench;
  Firmware& firmware = context.firmware;
  bench.reset(8);
  ApbResult first = bench.apb(false, HMP_ADAPT_STATUS, 0);
  checks().expect(first.setup_cycle == 0 && first.complete_cycle == 2 && first.rdata == 0 && !first.slverr, "reset",
                  format("ADAPT_STATUS read set up in cycle %lld completed in cycle %lld with 0x%08x%s",
                         static_cast<long long>(first.setup_cycle), static_cast<long long>(first.complete_cycle),
                         first.rdata, first.slverr ? " and PSLVERR" : ""));
  ApbResult early = window_access(context, true, HMP_COEF(HMP_VEC_NEW, 0, 0), 0x01234567u);
  checks().expect(early.slverr && early.complete_cycle < kVectorInitCycles, "reset",
                  format("c_new write completed in cycle %lld after reset%s, expected PSLVERR within the first %lld "
                         "cycles",
                         static_cast<long long>(early.complete_cycle), early.slverr ? " with PSLVERR" : "",
                         static_cast<long long>(kVectorInitCycles)));
  expect_reset_state(context, "after the first reset");

  // dirty state before the second reset
  for (const auto& entry : kAdaptMasks) {
    firmware.write(entry.address, 0xFFFFFFFFu);
    uint32_t value = firmware.read(entry.address);
    checks().expect(value == entry.value, "registers",
                    format("0x%04x reads 0x%08x after writing all ones, expected 0x%08x", entry.address, value,
                           entry.value));
  }
  firmware.write(HMP_GAIN_BOUND, 0x8000);
  CoefVector candidate = identity_vector(context);
  candidate[0].i = fixed(0.75);
  candidate[1].q = fixed(0.125);
  candidate[coefficient_count(context) - 1].i = fixed(-0.0625);
  for (size_t index = 0; index < candidate.size(); index++) {
    uint32_t real = static_cast<uint32_t>(candidate[index].i);
    uint32_t imaginary = static_cast<uint32_t>(candidate[index].q);
    bool refused = window_access(context, true, HMP_COEF(HMP_VEC_NEW, index, 0), real).slverr;
    refused |= window_access(context, true, HMP_COEF(HMP_VEC_NEW, index, 1), imaginary).slverr;
    checks().expect(!refused, "window", format("c_new write of coefficient %zu while idle got PSLVERR", index));
  }
  firmware.write(HMP_DPD_CTRL, HMP_DPD_BUILD);
  wait_build_idle(context, "BUILD before the mid-run reset");
  uint32_t dpd = firmware.read(HMP_DPD_STATUS);
  checks().expect(HMP_DPD_STATUS_LAST_REJECT(dpd) == HMP_REJECT_NONE && (dpd & HMP_DPD_STATUS_ACTIVE_VALID), "build",
                  format("DPD_STATUS 0x%08x after a passing BUILD", dpd));
  expect_vector(read_vector(context, HMP_VEC_CUR, "after the BUILD"), candidate, "c_cur",
                "c_cur after a passing BUILD");
  firmware.write(HMP_SETTLE, 16);
  firmware.write(HMP_DPD_CTRL, HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(3) | HMP_DPD_MU(kMuHalf));
  bench.run(200);
  uint32_t status = firmware.read(HMP_STATUS);
  checks().expect((status & HMP_STATUS_ADAPT_BUSY) != 0, "adapt_status",
                  format("STATUS 0x%08x with a run waiting for transmission, expected ADAPT_BUSY", status));

  // window access in cycle 0
  bench.reset(3);
  Firmware fresh(bench);
  Context again{context.options, context.params, bench, fresh, context.scoreboard, context.random};
  ApbResult window = bench.apb(false, HMP_COEF(HMP_VEC_CUR, 0, 0), 0);
  checks().expect(window.setup_cycle == 0 && window.rdata == static_cast<uint32_t>(kOne) && !window.slverr &&
                      window.waits <= kWindowWaits,
                  "reset",
                  format("c_cur[0] read set up in cycle %lld after a reset in mid-run: 0x%08x in cycle %lld%s",
                         static_cast<long long>(window.setup_cycle), window.rdata,
                         static_cast<long long>(window.complete_cycle), window.slverr ? " with PSLVERR" : ""));
  early = window_access(again, true, HMP_COEF(HMP_VEC_NEW, 1, 1), 0x01234567u);
  checks().expect(early.slverr, "reset", "c_new write right after a reset in mid-run was accepted");
  expect_reset_state(again, "after a reset in mid-run");

  // identity BUILD after the vectors are set
  identity_build(again, "identity BUILD after reset");

  // identity BUILD while they are being set
  bench.reset(3);
  Firmware last(bench);
  Context third{context.options, context.params, bench, last, context.scoreboard, context.random};
  identity_build(third, "identity BUILD written in the first cycles after reset");
}

// refusals idle, during a run and during a build
void adapt_refusals(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  const uint32_t enable = HMP_DPD_ENABLE;

  struct Command {
    uint32_t value;
    const char* reason;
  };
  auto refuse = [&](const Command& command, const std::string& when, bool steady = true) {
    uint32_t control = firmware.read(HMP_DPD_CTRL);
    uint32_t status = firmware.read(HMP_STATUS);
    uint32_t dpd = firmware.read(HMP_DPD_STATUS);
    uint32_t phase = phase_now(context);
    uint32_t stamp = firmware.read(HMP_SWAP_TS);
    firmware.write_refused(HMP_DPD_CTRL, command.value, when + ": " + command.reason);
    context.bench.run(80);
    std::string what = format("%s, after a refused %s", when.c_str(), command.reason);
    checks().expect(firmware.read(HMP_DPD_CTRL) == control, "side_effect", what + ": DPD_CTRL changed");
    checks().expect(firmware.read(HMP_STATUS) == status, "side_effect", what + ": STATUS changed");
    checks().expect(firmware.read(HMP_DPD_STATUS) == dpd, "side_effect", what + ": DPD_STATUS changed");
    if (steady) checks().expect(phase_now(context) == phase, "side_effect", what + ": ADAPT_STATUS.PHASE changed");
    checks().expect(firmware.read(HMP_SWAP_TS) == stamp, "side_effect", what + ": SWAP_TS changed");
  };

  // idle, with a fresh shadow bank
  expect_windows_free(context, "idle");
  const Command idle[] = {
      {enable | HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(0) | HMP_DPD_MU(kMuHalf), "ADAPT with ITER_COUNT 0"},
      {enable | HMP_DPD_ADAPT | HMP_DPD_BUILD | HMP_DPD_ITER_COUNT(1), "ADAPT and BUILD"},
      {enable | HMP_DPD_ADAPT | HMP_DPD_LUT_SWAP | HMP_DPD_ITER_COUNT(1), "ADAPT and LUT_SWAP"},
      {enable | HMP_DPD_BUILD | HMP_DPD_LUT_SWAP, "BUILD and LUT_SWAP"},
      {enable | HMP_DPD_ADAPT | HMP_DPD_BUILD | HMP_DPD_LUT_SWAP | HMP_DPD_ITER_COUNT(1), "all three commands"},
      {enable | HMP_DPD_ABORT | HMP_DPD_BUILD, "ABORT with BUILD"},
      {enable | HMP_DPD_ABORT | HMP_DPD_LUT_SWAP, "ABORT with LUT_SWAP"},
      {enable | HMP_DPD_ABORT | HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(1), "ABORT with ADAPT"},
  };
  for (const auto& command : idle) refuse(command, "idle");

  // read-only and unmapped words
  CoefVector current = adapt.read_coef(HMP_VEC_CUR);
  CoefVector solution = adapt.read_coef(HMP_VEC_LS);
  uint32_t reference = window_access(context, false, HMP_REF_CAPTURE(5)).rdata;
  uint32_t gram = window_access(context, false, HMP_GRAM_WORD(1, 3)).rdata;
  const uint32_t read_only[] = {HMP_COEF(HMP_VEC_CUR, 0, 0), HMP_COEF(HMP_VEC_CUR, 1, 1), HMP_COEF(HMP_VEC_LS, 0, 0),
                                HMP_REF_CAPTURE(5),          HMP_OBS_CAPTURE(5),          HMP_GRAM_WORD(1, 3)};
  for (uint32_t address : read_only) window_refused(context, true, address, "idle, read-only window");
  int top = coefficient_count(context);
  std::vector<uint32_t> unmapped = {HMP_COEF(3, 0, 0), 0x3FFCu};
  if (top < 32) {
    unmapped.push_back(HMP_COEF(HMP_VEC_NEW, top, 0));
    unmapped.push_back(HMP_COEF(HMP_VEC_CUR, 31, 1));
  }
  uint32_t length = static_cast<uint32_t>(context.params.capture_len);
  if (HMP_REF_CAPTURE(length) < HMP_OBS_CAPTURE(0)) {
    unmapped.push_back(HMP_REF_CAPTURE(length));
    unmapped.push_back(HMP_OBS_CAPTURE(length));
  }
  for (uint32_t address : unmapped) {
    window_refused(context, false, address, "idle, unmapped window word");
    window_refused(context, true, address, "idle, unmapped window word");
  }
  ApbResult partial = window_access(context, true, HMP_COEF(HMP_VEC_NEW, 0, 0), 0x12345678u, 0x3);
  checks().expect(partial.slverr, "pslverr", "c_new write with pstrb 0x3 was accepted");
  expect_vector(adapt.read_coef(HMP_VEC_CUR), current, "side_effect", "c_cur after refused writes");
  expect_vector(adapt.read_coef(HMP_VEC_LS), solution, "side_effect", "c_ls after refused writes");
  expect_vector(adapt.read_coef(HMP_VEC_NEW), identity_vector(context), "side_effect", "c_new after refused writes");
  checks().expect(window_access(context, false, HMP_REF_CAPTURE(5)).rdata == reference, "side_effect",
                  "reference capture word changed by a refused write");
  checks().expect(window_access(context, false, HMP_GRAM_WORD(1, 3)).rdata == gram, "side_effect",
                  "Gram word changed by a refused write");

  // c_new writable while idle
  CoefVector written = identity_vector(context);
  written[2] = Coef{fixed(0.01), fixed(-0.02)};
  checks().expect(adapt.write_coef(HMP_VEC_NEW, written), "window", "c_new write while idle got PSLVERR");
  expect_vector(adapt.read_coef(HMP_VEC_NEW), written, "window", "c_new read-back");
  checks().expect(adapt.write_coef(HMP_VEC_NEW, identity_vector(context)), "window", "c_new write got PSLVERR");

  // abort with no run
  uint32_t dpd = firmware.read(HMP_DPD_STATUS);
  firmware.write(HMP_DPD_CTRL, enable | HMP_DPD_ABORT);
  context.bench.run(200);
  uint32_t irq = firmware.read(HMP_IRQ_STATUS);
  checks().expect((irq & (HMP_IRQ_ADAPT_REJECT | HMP_IRQ_ADAPT_DONE)) == 0, "abort",
                  format("ABORT with no run raised an interrupt (IRQ_STATUS 0x%08x)", irq));
  checks().expect(firmware.read(HMP_DPD_STATUS) == dpd, "abort", "ABORT with no run changed DPD_STATUS");

  // run held in WAIT
  adapt.tdd_always(false);
  Kept before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "run held in WAIT");
  context.bench.run(300);
  uint32_t phase = phase_now(context);
  checks().expect(phase == HMP_PHASE_WAIT, "adapt_phase",
                  format("PHASE %u (%s) with tdd_tx_on low, expected WAIT", phase, phase_name(phase)));
  const Command running[] = {
      {enable | HMP_DPD_BUILD, "BUILD during a run"},
      {enable | HMP_DPD_LUT_SWAP, "LUT_SWAP during a run"},
      {enable | HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(1) | HMP_DPD_MU(kMuHalf), "ADAPT during a run"},
      {enable | HMP_DPD_ADAPT | HMP_DPD_ABORT | HMP_DPD_ITER_COUNT(1), "ADAPT with ABORT during a run"},
      {enable | HMP_DPD_BUILD | HMP_DPD_ABORT, "BUILD with ABORT during a run"},
      {enable | HMP_DPD_LUT_SWAP | HMP_DPD_ABORT, "LUT_SWAP with ABORT during a run"},
  };
  for (const auto& command : running) refuse(command, "run in WAIT");
  for (uint32_t address : window_words(context)) window_refused(context, false, address, "run in WAIT");
  window_refused(context, true, HMP_COEF(HMP_VEC_NEW, 0, 0), "run in WAIT");
  refuse_settings(context, "run in WAIT");

  // plain DPD_CTRL write during a run
  uint32_t control = firmware.read(HMP_DPD_CTRL);
  firmware.write(HMP_DPD_CTRL, enable | HMP_DPD_ITER_COUNT(7) | HMP_DPD_MU(0x1234));
  uint32_t after = firmware.read(HMP_DPD_CTRL);
  checks().expect(after == control, "registers",
                  format("DPD_CTRL 0x%08x after writing ITER_COUNT 7 and MU 0x1234 during a run, expected 0x%08x",
                         after, control));

  // windows through the phases
  adapt.tdd_always(true);
  const uint32_t phases[] = {HMP_PHASE_CAPTURE, HMP_PHASE_ALIGN};
  for (uint32_t step : phases) {
    if (!reach_phase(context, step, "refusals")) break;
    std::string when = format("run in %s", phase_name(step));
    window_refused(context, false, HMP_REF_CAPTURE(0), when);
    window_refused(context, false, HMP_OBS_CAPTURE(1), when);
    window_refused(context, false, HMP_GRAM_WORD(0, 0), when);
    window_refused(context, false, HMP_COEF(HMP_VEC_CUR, 0, 0), when);
    window_refused(context, true, HMP_COEF(HMP_VEC_NEW, 0, 0), when);
    refuse(running[0], when, false);
    refuse(running[1], when, false);
  }
  abort_and_check(context, adapt, before, false, "ABORT after the refusals of a run");
  expect_vector(adapt.read_coef(HMP_VEC_NEW), identity_vector(context), "side_effect",
                "c_new after refused writes during the run");

  // LAST_REJECT at a new run
  refuse(idle[0], "after an aborted run");
  before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "run after the abort");
  dpd = firmware.read(HMP_DPD_STATUS);
  checks().expect(HMP_DPD_STATUS_LAST_REJECT(dpd) == HMP_REJECT_NONE, "reject_reason",
                  format("DPD_STATUS 0x%08x after a new ADAPT, expected LAST_REJECT NONE", dpd));
  abort_and_check(context, adapt, before, false, "second ABORT");

  // during a build
  struct BuildCase {
    bool command;
    bool write;
    uint32_t address_or_value;
    bool refused;
    const char* what;
  };
  uint32_t settle = firmware.read(HMP_SETTLE);
  uint32_t bound = firmware.read(HMP_GAIN_BOUND);
  const BuildCase during[] = {
      {true, true, enable | HMP_DPD_BUILD, true, "BUILD during a build"},
      {true, true, enable | HMP_DPD_LUT_SWAP, true, "LUT_SWAP during a build"},
      {true, true, enable | HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(1) | HMP_DPD_MU(kMuHalf), true, "ADAPT during a build"},
      {false, false, HMP_COEF(HMP_VEC_CUR, 0, 0), true, "c_cur read during a build"},
      {false, true, HMP_COEF(HMP_VEC_NEW, 0, 0), true, "c_new write during a build"},
      {false, false, HMP_COEF(HMP_VEC_LS, 1, 1), true, "c_ls read during a build"},
      {false, false, HMP_REF_CAPTURE(0), false, "reference capture read during a build"},
      {false, false, HMP_OBS_CAPTURE(0), false, "observation capture read during a build"},
      {false, false, HMP_GRAM_WORD(0, 0), true, "Gram read during a build"},
      {false, true, HMP_LUT_ENTRY(0, 0), true, "LUT window write during a build"},
      {false, true, HMP_SETTLE, true, "SETTLE write during a build"},
      {false, true, HMP_GAIN_BOUND, true, "GAIN_BOUND write during a build"},
  };
  for (const auto& item : during) {
    Kept kept = keep(context, adapt);
    if (!checks().expect(adapt.start_build(), "build", format("BUILD before %s got PSLVERR", item.what))) continue;
    ApbResult result = item.command ? firmware.access(true, HMP_DPD_CTRL, item.address_or_value)
                                    : context.bench.apb(item.write, item.address_or_value, 0x00000100u);
    uint32_t status = firmware.read(HMP_STATUS);
    bool placed = checks().expect((status & HMP_STATUS_BUILD_BUSY) != 0, "build",
                                  format("%s: the build was over before the access could be placed (STATUS 0x%08x)",
                                         item.what, status));
    if (placed) {
      checks().expect(result.slverr == item.refused, item.refused ? "pslverr" : "window",
                      format("%s: PSLVERR %d, expected %d", item.what, result.slverr, item.refused));
    }
    RunEnd end = adapt.wait_end(kBuildWatchdog);
    checks().expect(end.done && !end.rejected && end.swaps == 1, "build",
                    format("%s: the BUILD ended with done %d, reject %d (%s), %d swap(s)", item.what, end.done,
                           end.rejected, reason_name(end.reason), end.swaps));
    expect_accepted(context, adapt, kept, item.what);
    expect_vector(adapt.read_coef(HMP_VEC_NEW), identity_vector(context), "side_effect",
                  format("%s, c_new afterwards", item.what));
    checks().expect(firmware.read(HMP_SETTLE) == settle && firmware.read(HMP_GAIN_BOUND) == bound, "side_effect",
                    format("%s: SETTLE or GAIN_BOUND changed", item.what));
  }
  adapt.finish();
}

// LUT_SWAP written back to back through the BUILD phase of a run, with a whole shadow bank before the run, so
// only the active run can refuse it
void lut_swap_in_build(Context& context) {
  Adapt adapt(context);
  adapt.start(base_setup());
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  const std::string what = "LUT_SWAP in the BUILD phase of a run";
  const uint32_t command = (firmware.dpd_enable ? HMP_DPD_ENABLE : 0u) | HMP_DPD_LUT_SWAP;

  // accepted while idle
  uint32_t status = firmware.read(HMP_STATUS);
  checks().expect((status & HMP_STATUS_LUT_STALE) == 0, "lut_stale",
                  format("STATUS 0x%08x before the run, expected LUT_STALE clear", status));
  checks().expect(firmware.lut_swap(), "lut_swap", "LUT_SWAP of the whole shadow bank while idle was refused");

  Kept before = keep(context, adapt);
  uint32_t dpd = firmware.read(HMP_DPD_STATUS);
  uint32_t control = 0;
  uint32_t kept = 0;
  int written = 0;
  int inside = 0;
  int accepted = 0;
  auto during = [&]() {
    if (!reach_phase(context, HMP_PHASE_BUILD, what)) return;
    control = firmware.read(HMP_DPD_CTRL);
    for (;;) {
      ApbResult result = firmware.access(true, HMP_DPD_CTRL, command);
      written++;
      if (!result.slverr && accepted++ < 4) {
        checks().miss("pslverr", format("%s: write %d of 0x%08x, set up in cycle %lld and completed in cycle %lld, "
                                        "was accepted, expected PSLVERR while the run is active",
                                        what.c_str(), written, command, static_cast<long long>(result.setup_cycle),
                                        static_cast<long long>(result.complete_cycle)));
      }
      uint32_t phase = HMP_ADAPT_PHASE(bench.apb(false, HMP_ADAPT_STATUS, 0).rdata);
      if (phase != HMP_PHASE_BUILD) break;
      inside++;
    }
    kept = firmware.read(HMP_DPD_CTRL);
  };
  bool passed = adapt.checked_iteration(kMuHalf, 1, during);

  // refusals
  checks().note(format("%d LUT_SWAP writes from the first BUILD read, %d of them with BUILD read after them", written,
                       inside));
  checks().expect(inside > 0, "scenario", what + ": no LUT_SWAP write lay between two reads of BUILD");
  checks().expect(accepted == 0, "pslverr", format("%s: %d of %d writes accepted", what.c_str(), accepted, written));
  checks().expect(kept == control, "side_effect",
                  format("%s: DPD_CTRL 0x%08x after the writes, 0x%08x before them", what.c_str(), kept, control));
  uint32_t dpd_after = firmware.read(HMP_DPD_STATUS);
  checks().expect((dpd_after & HMP_DPD_STATUS_ENABLED) == (dpd & HMP_DPD_STATUS_ENABLED) &&
                      HMP_DPD_STATUS_LAST_REJECT(dpd_after) == HMP_REJECT_NONE,
                  "side_effect",
                  format("%s: DPD_STATUS 0x%08x after the run, 0x%08x before it, expected ENABLED kept and "
                         "LAST_REJECT NONE",
                         what.c_str(), dpd_after, dpd));

  // one swap, of the passing build
  if (passed) expect_accepted(context, adapt, before, what);
  const std::vector<BuildRecord>& builds = adapt.builds();
  if (checks().expect(!builds.empty(), "lut_build", what + ": no build seen on the LUT build port")) {
    const BuildRecord& build = builds.back();
    checks().expect(build.adaptation && build.passed && !build.stale && build.swap_ack_cycle > build.first_write_cycle,
                    "lut_build",
                    format("%s: last build adaptation %d, pass %d, stale %d, first write in cycle %lld, swap "
                           "acknowledge in cycle %lld",
                           what.c_str(), build.adaptation, build.passed, build.stale,
                           static_cast<long long>(build.first_write_cycle),
                           static_cast<long long>(build.swap_ack_cycle)));
  }

  // accepted again once idle
  checks().expect(firmware.lut_swap(), "lut_swap", what + ": LUT_SWAP after the run was refused");
  adapt.finish();
}

// long enough to cover SETTLE and the whole capture
int64_t force_span(Context& context) {
  return context.firmware.read(HMP_SETTLE) + context.params.capture_len / 2 + 4000;
}

// a run on a forced capture, which must reject
void forced_reject(Context& context, Adapt& adapt, ObsForce force, int64_t span, uint32_t reason,
                   const std::string& what) {
  Bench& bench = context.bench;
  Kept before = keep(context, adapt);
  adapt.obs_force(force, bench.cycle(), bench.cycle() + span);
  start_run(adapt, 1, kMuHalf, what);
  RunEnd end = adapt.wait_end(kRunWatchdog);
  expect_reject(context, adapt, end, reason, before, false, what);
}

// saturated capture
void saturated_capture(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;

  int64_t span = force_span(context);
  forced_reject(context, adapt, ObsForce::kSaturate, span, HMP_REJECT_SATURATED, "saturated capture");
  AlignReport report = adapt.align();
  uint32_t limit = firmware.read(HMP_SAT_LIMIT);
  checks().expect(report.capture_sat > limit && report.capture_sat <= static_cast<uint32_t>(context.params.capture_len),
                  "capture",
                  format("CAPTURE_SAT %u after a saturated capture, SAT_LIMIT %u", report.capture_sat, limit));

  // saturated and below SILENT_LIMIT
  uint32_t silent = firmware.read(HMP_SILENT_LIMIT);
  firmware.write(HMP_SILENT_LIMIT, 0xFFFFFFF);
  forced_reject(context, adapt, ObsForce::kSaturate, span, HMP_REJECT_SATURATED,
                "saturated capture under SILENT_LIMIT 0xfffffff");
  firmware.write(HMP_SILENT_LIMIT, silent);

  // under SAT_LIMIT 0xffff
  firmware.write(HMP_SAT_LIMIT, 0xFFFF);
  Kept before = keep(context, adapt);
  int64_t force_end = bench.cycle() + span;
  adapt.obs_force(ObsForce::kSaturate, bench.cycle(), force_end);
  start_run(adapt, 1, kMuHalf, "saturated capture under SAT_LIMIT 0xffff");
  if (reach_phase(context, HMP_PHASE_ALIGN, "saturated capture under SAT_LIMIT 0xffff")) {
    uint32_t count = firmware.read(HMP_CAPTURE_SAT);
    checks().expect(count > limit, "capture", format("CAPTURE_SAT %u of the second saturated capture", count));
  }
  abort_and_check(context, adapt, before, false, "abort after a saturated capture was let through");

  // clean capture
  firmware.write(HMP_SAT_LIMIT, limit);
  bench.run_until_cycle(force_end);
  before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "clean capture");
  if (reach_phase(context, HMP_PHASE_ALIGN, "clean capture")) {
    uint32_t count = firmware.read(HMP_CAPTURE_SAT);
    checks().expect(count <= limit, "capture", format("CAPTURE_SAT %u of a clean capture, SAT_LIMIT %u", count, limit));
  }
  abort_and_check(context, adapt, before, false, "abort after a clean capture");
  adapt.finish();
}

// near-silent capture
void silent_capture(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;

  int64_t span = force_span(context);
  forced_reject(context, adapt, ObsForce::kSilent, span, HMP_REJECT_SILENT, "silent capture");
  AlignReport report = adapt.align();
  uint32_t limit = firmware.read(HMP_SILENT_LIMIT);
  checks().expect(report.capture_power < limit, "capture",
                  format("CAPTURE_POWER %u after a silent capture, SILENT_LIMIT %u", report.capture_power, limit));
  checks().expect(report.capture_peak >= report.capture_power, "capture",
                  format("CAPTURE_PEAK %u below CAPTURE_POWER %u", report.capture_peak, report.capture_power));

  // under SILENT_LIMIT 0
  firmware.write(HMP_SILENT_LIMIT, 0);
  Kept before = keep(context, adapt);
  int64_t force_end = bench.cycle() + span;
  adapt.obs_force(ObsForce::kSilent, bench.cycle(), force_end);
  start_run(adapt, 1, kMuHalf, "silent capture under SILENT_LIMIT 0");
  reach_phase(context, HMP_PHASE_ALIGN, "silent capture under SILENT_LIMIT 0");
  abort_and_check(context, adapt, before, false, "abort after a silent capture was let through");

  // normal capture
  firmware.write(HMP_SILENT_LIMIT, limit);
  bench.run_until_cycle(force_end);
  before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "normal capture");
  if (reach_phase(context, HMP_PHASE_ALIGN, "normal capture")) {
    uint32_t power = firmware.read(HMP_CAPTURE_POWER);
    checks().expect(power >= limit, "capture",
                    format("CAPTURE_POWER %u of a normal capture, SILENT_LIMIT %u", power, limit));
  }
  abort_and_check(context, adapt, before, false, "abort after a normal capture");
  adapt.finish();
}

// two discarded captures, then a whole iteration
void tdd_restart(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  uint32_t settle = firmware.read(HMP_SETTLE);
  uint32_t restarts = firmware.read(HMP_RESTART_COUNT);
  CoefVector current = adapt.read_coef(HMP_VEC_CUR);

  start_run(adapt, 1, kMuHalf, "TDD restart");

  // a DC step keeps the estimate moving through the discarded captures, as in the abort tests
  hmp::ObsConfig moved = setup.obs;
  moved.dc_offset = {80.0, 50.0};
  adapt.obs_config(moved);
  reach_phase(context, HMP_PHASE_CAPTURE, "first capture");
  int64_t fall = bench.cycle() + 40;
  adapt.tdd_fall(fall, 300);
  bench.run_until_cycle(fall + 20);
  adapt.record_capture_stamp();
  uint32_t phase = phase_now(context);
  checks().expect(phase == HMP_PHASE_WAIT, "adapt_phase",
                  format("PHASE %u (%s) after tdd_tx_on fell during a capture, expected WAIT", phase,
                         phase_name(phase)));
  uint32_t count = firmware.read(HMP_RESTART_COUNT);
  checks().expect(count == restarts + 1, "restart_count",
                  format("RESTART_COUNT %u after one discarded capture, expected %u", count, restarts + 1));

  reach_phase(context, HMP_PHASE_CAPTURE, "second capture");
  int64_t gap = bench.cycle() + 40;
  adapt.obs_gap(gap, 3);
  bench.run_until_cycle(gap + 20);
  adapt.record_capture_stamp();
  phase = phase_now(context);
  checks().expect(phase == HMP_PHASE_WAIT, "adapt_phase",
                  format("PHASE %u (%s) after obs_valid dropped during a capture, expected WAIT", phase,
                         phase_name(phase)));

  RunEnd end = adapt.wait_end(kRunWatchdog);
  checks().expect(end.done && !end.rejected && end.iterations == 1, "adapt_end",
                  format("TDD restart: done %d, reject %d (%s), %d iteration(s)", end.done, end.rejected,
                         reason_name(end.reason), end.iterations));
  count = firmware.read(HMP_RESTART_COUNT);
  checks().expect(count == restarts + 2, "restart_count",
                  format("RESTART_COUNT %u after two discarded captures, expected %u", count, restarts + 2));

  // capture after the gap
  uint32_t stamp = firmware.read(HMP_CAPTURE_TS);
  uint64_t earliest = sample_at(context, gap + settle);
  uint64_t latest = sample_at(context, gap + settle + 8);
  checks().expect(stamp >= earliest && stamp <= latest, "capture_ts",
                  format("CAPTURE_TS %u, expected the capture after the gap in cycle %lld and SETTLE %u (samples %llu "
                         "to %llu)",
                         stamp, static_cast<long long>(gap), settle, static_cast<unsigned long long>(earliest),
                         static_cast<unsigned long long>(latest)));
  expect_reference(context, stamp, "TDD restart");

  // the completing capture replayed with the estimate resumed after each discarded one
  if (end.done) adapt.check_readback(current, kMuHalf, 1);
  adapt.finish();
}

// restart limit
void restart_limit(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  uint32_t settle = firmware.read(HMP_SETTLE);
  Bench& bench = context.bench;

  // a fall during the settle time
  uint32_t restarts = firmware.read(HMP_RESTART_COUNT);
  Kept held = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "fall during the settle time");
  int64_t fall = bench.cycle() + settle / 2;
  adapt.tdd_fall(fall, 200);
  if (reach_phase(context, HMP_PHASE_CAPTURE, "fall during the settle time")) {
    uint32_t count = firmware.read(HMP_RESTART_COUNT);
    checks().expect(count == restarts, "restart_count",
                    format("RESTART_COUNT moved from %u to %u for a fall before the capture started", restarts, count));
    uint32_t stamp = firmware.read(HMP_CAPTURE_TS);
    uint64_t earliest = sample_at(context, fall + 200 + settle);
    checks().expect(stamp >= earliest, "capture_ts",
                    format("CAPTURE_TS %u, but tdd_tx_on was low until cycle %lld and SETTLE is %u (sample %llu)",
                           stamp, static_cast<long long>(fall + 200), settle,
                           static_cast<unsigned long long>(earliest)));
  }
  abort_and_check(context, adapt, held, false, "abort after a fall during the settle time");

  const uint32_t limits[] = {2, 0};
  for (uint32_t limit : limits) {
    std::string what = format("RESTART_LIMIT %u", limit);
    firmware.write(HMP_RESTART_LIMIT, limit);
    restarts = firmware.read(HMP_RESTART_COUNT);
    int64_t on = settle + 600;
    int64_t off = 300;
    adapt.tdd_bursts(on, off);
    Kept before = keep(context, adapt);
    start_run(adapt, 1, kMuHalf, what);
    RunEnd end = adapt.wait_end((limit + 3) * (on + off) + 20000);
    expect_reject(context, adapt, end, HMP_REJECT_RESTART_LIMIT, before, false, what);
    uint32_t count = firmware.read(HMP_RESTART_COUNT);
    checks().expect(count == restarts + limit, "restart_count",
                    format("%s: RESTART_COUNT moved from %u to %u, expected %u restarts before the reject",
                           what.c_str(), restarts, count, limit));
  }

  firmware.write(HMP_RESTART_LIMIT, 4);
  adapt.tdd_always(true);
  Kept before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "steady transmission after the limit");
  reach_phase(context, HMP_PHASE_ALIGN, "steady transmission after the limit");
  abort_and_check(context, adapt, before, false, "abort after the restart-limit runs");
  adapt.finish();
}

// bursts shorter than a capture
void short_bursts(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  uint32_t settle = firmware.read(HMP_SETTLE);
  uint32_t limit = firmware.read(HMP_RESTART_LIMIT);
  uint32_t restarts = firmware.read(HMP_RESTART_COUNT);
  int64_t capture = context.params.capture_len / 2;
  int64_t on = settle + capture * 3 / 4;
  int64_t off = 500;
  adapt.tdd_bursts(on, off);

  Kept before = keep(context, adapt);
  start_run(adapt, 2, kMuHalf, "short bursts");
  RunEnd end = adapt.wait_end((limit + 3) * (on + off));
  expect_reject(context, adapt, end, HMP_REJECT_RESTART_LIMIT, before, false, "short bursts");
  checks().expect(end.iterations == 0, "adapt_end",
                  format("short bursts: %d iteration(s) accepted, expected none", end.iterations));
  uint32_t count = firmware.read(HMP_RESTART_COUNT);
  checks().expect(count == restarts + limit, "restart_count",
                  format("short bursts: RESTART_COUNT moved from %u to %u, expected %u", restarts, count, limit));
  adapt.finish();
}

void abort_in(Context& context, uint32_t phase) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  std::string what = format("ABORT in %s", phase_name(phase));
  if (phase == HMP_PHASE_WAIT) adapt.tdd_always(false);

  Kept before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, what);

  // A DC step at the start of the run keeps the estimate moving through the aborted capture, so the next
  // capture's stored samples depend on the cycle in which the estimate resumed.
  if (phase == HMP_PHASE_CAPTURE) {
    hmp::ObsConfig moved = setup.obs;
    moved.dc_offset = {80.0, 50.0};
    adapt.obs_config(moved);
  }
  if (reach_phase(context, phase, what)) {
    if (phase == HMP_PHASE_WAIT) {
      context.bench.run(2000);
      uint32_t now = phase_now(context);
      checks().expect(now == HMP_PHASE_WAIT, "adapt_phase",
                      format("PHASE %u (%s) with tdd_tx_on low, expected WAIT", now, phase_name(now)));
    }
    RunEnd end = abort_and_check(context, adapt, before, phase == HMP_PHASE_BUILD, what);
    checks().expect(end.iterations == 0, "adapt_end",
                    format("%s: %d iteration(s) accepted, expected none", what.c_str(), end.iterations));
  } else {
    adapt.abort();
    adapt.wait_end(kRunWatchdog);
  }

  // the next iteration starts at once, and its capture is replayed with the DC estimate resumed after the
  // cycle of the ABORT write
  if (phase == HMP_PHASE_WAIT) adapt.tdd_always(true);
  checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", what + ": the iteration after the abort failed");
  adapt.finish();
}

void abort_wait(Context& context) { abort_in(context, HMP_PHASE_WAIT); }
void abort_capture(Context& context) { abort_in(context, HMP_PHASE_CAPTURE); }
void abort_align(Context& context) { abort_in(context, HMP_PHASE_ALIGN); }
void abort_accum(Context& context) { abort_in(context, HMP_PHASE_ACCUM); }
void abort_solve(Context& context) { abort_in(context, HMP_PHASE_SOLVE); }
void abort_build(Context& context) { abort_in(context, HMP_PHASE_BUILD); }

// abort after the grant
void abort_after_grant(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Kept before = keep(context, adapt);
  start_run(adapt, 2, kMuHalf, "ABORT after the grant");
  bool placed = reach_phase(context, HMP_PHASE_SWAP, "ABORT after the grant");
  checks().expect(adapt.abort(), "abort", "ABORT after the grant got PSLVERR");
  RunEnd end = adapt.wait_end(kRunWatchdog);
  if (placed) {
    expect_reject_after_grant(context, adapt, end, HMP_REJECT_ABORTED, before, "ABORT after the grant");
    checks().expect(!vector_difference(adapt.read_coef(HMP_VEC_CUR), before.current).empty(), "c_cur",
                    "ABORT after the grant: c_cur equals the value before the run, the update did not land");
    uint32_t irq = firmware.read(HMP_IRQ_STATUS);
    checks().expect((irq & HMP_IRQ_ADAPT_DONE) == 0, "irq",
                    format("ABORT after the grant: IRQ_STATUS 0x%08x shows ADAPT_DONE", irq));
  }
  checks().expect(adapt.checked_iteration(kMuHalf, 2), "adapt_end", "iteration after ABORT after the grant failed");
  adapt.finish();
}

// mute before and after the grant
void guard_grant(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  enable_open_guard(context, 0x400);

  // build length
  Kept before = keep(context, adapt);
  Timeline timeline = polled_run(context, adapt, 1, kMuHalf, "timing iteration");
  checks().expect(timeline.end.done && timeline.end.iterations == 1, "adapt_end", "timing iteration was not accepted");
  expect_accepted(context, adapt, before, "timing iteration");
  int64_t build_length = timeline.first[HMP_PHASE_SWAP] - timeline.first[HMP_PHASE_BUILD];
  checks().expect(timeline.first[HMP_PHASE_BUILD] >= 0 && timeline.first[HMP_PHASE_SWAP] > 0, "adapt_phase",
                  "timing iteration: BUILD and SWAP were not both read");
  checks().note(format("build phase read for %lld cycles before SWAP", static_cast<long long>(build_length)));

  // late in the build
  before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "mute before the grant");
  if (reach_phase(context, HMP_PHASE_BUILD, "mute before the grant")) {
    bench.run(std::max<int64_t>(0, build_length - 16));
    uint32_t phase = phase_now(context);
    firmware.guard_action(GuardAction::kMute);
    checks().expect(phase == HMP_PHASE_BUILD, "scenario",
                    format("mute before the grant: PHASE %s just before the mute, the mute was not placed in the build",
                           phase_name(phase)));
    RunEnd end = adapt.wait_end(kRunWatchdog);
    expect_reject(context, adapt, end, HMP_REJECT_GUARD, before, true, "mute before the grant");
  } else {
    adapt.wait_end(kRunWatchdog);
  }
  release_guard(context, "mute before the grant");

  // in the swap
  before = keep(context, adapt);
  start_run(adapt, 2, kMuHalf, "mute after the grant");
  bool placed = reach_phase(context, HMP_PHASE_SWAP, "mute after the grant");
  firmware.guard_action(GuardAction::kMute);
  RunEnd end = adapt.wait_end(kRunWatchdog);
  if (placed) {
    expect_reject_after_grant(context, adapt, end, HMP_REJECT_GUARD, before, "mute after the grant");
  }
  release_guard(context, "mute after the grant");
  checks().expect(adapt.checked_iteration(kMuHalf, 3), "adapt_end", "iteration after the guard cases failed");
  adapt.finish();
}

// A measured peak trip placed at a chosen cycle of the build. The guard is enabled with a peak limit of zero, so it
// trips on the first pair of its window. Cycles are counted from the build's first LUT write, whose distance to
// the swap request is the same in every iteration. A trip early in the build must reject with GUARD and no swap,
// one after the swap request must leave the swap and reject the next iteration. The last cycle that rejects is
// found by bisection and both of its neighbours are run, and every outcome must agree with one boundary.
void guard_trip_grant(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  hmp::GuardLimits open;
  hmp::GuardLimits any_peak;
  any_peak.peak_limit = 0;
  any_peak.peak_count = 0;
  const uint32_t ramp_step = 0x400;
  firmware.set_guard_limits(open, ramp_step);

  if (!checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "timing iteration failed") ||
      !checks().expect(!adapt.builds().empty() && adapt.builds().back().swap_req_cycle >= 0, "lut_build",
                       "timing iteration: no swap request on the LUT build port")) {
    adapt.finish();
    return;
  }
  const BuildRecord timing = adapt.builds().back();
  const int64_t to_request = timing.swap_req_cycle - timing.first_write_cycle;
  const int64_t to_ack = timing.swap_ack_cycle - timing.first_write_cycle;
  checks().note(format("timing iteration: swap request %lld and acknowledge %lld cycles after the first LUT write",
                       static_cast<long long>(to_request), static_cast<long long>(to_ack)));

  // one run with the ENABLE write completing `offset` cycles from the swap request; true if the swap stood
  std::map<int64_t, bool> outcomes;
  auto run_case = [&](int64_t offset) {
    std::string what = format("peak trip armed %+lld cycles from the swap request", static_cast<long long>(offset));
    firmware.guard_action(GuardAction::kDisable);
    firmware.set_guard_limits(any_peak, ramp_step);
    Kept before = keep(context, adapt);
    size_t builds_before = adapt.builds().size();
    if (!start_run(adapt, 2, kMuHalf, what)) return false;

    int64_t start = bench.cycle();
    while ((adapt.builds().size() == builds_before || adapt.builds().back().first_write_cycle < 0) &&
           bench.cycle() - start <= kRunWatchdog) {
      bench.step();
    }
    if (!checks().expect(adapt.builds().size() > builds_before, "scenario", what + ": the build never started")) {
      adapt.wait_end(kRunWatchdog);
      return false;
    }
    int64_t target = adapt.builds().back().first_write_cycle + to_request + offset;
    const GuardAction& last = firmware.guard_actions.back();
    int64_t waits = last.complete_cycle - last.setup_cycle - 1;
    while (bench.cycle() < target - 2 - waits) bench.step();
    firmware.guard_action(GuardAction::kEnable);
    int64_t written = firmware.guard_actions.back().complete_cycle;
    checks().expect(written == target, "scenario",
                    format("%s: ENABLE completed in cycle %lld, placed for %lld", what.c_str(),
                           static_cast<long long>(written), static_cast<long long>(target)));

    RunEnd end = adapt.wait_end(kRunWatchdog);
    bool swapped = end.swaps > 0;
    if (swapped) {
      const BuildRecord& build = adapt.builds().back();
      checks().expect(build.swap_req_cycle - build.first_write_cycle == to_request, "scenario",
                      format("%s: swap request %lld cycles after the first LUT write, %lld in the timing iteration",
                             what.c_str(), static_cast<long long>(build.swap_req_cycle - build.first_write_cycle),
                             static_cast<long long>(to_request)));
      expect_reject_after_grant(context, adapt, end, HMP_REJECT_GUARD, before, what + ", after the grant");
    } else {
      expect_reject(context, adapt, end, HMP_REJECT_GUARD, before, true, what + ", before the grant");
      checks().expect(end.iterations == 0, "adapt_end",
                      format("%s: %d iteration(s) accepted before the grant", what.c_str(), end.iterations));
    }
    checks().expect(firmware.read(HMP_GUARD_STATUS) & HMP_GUARD_CAUSE_PEAK, "guard_status",
                    what + ": GUARD_STATUS shows no peak trip");

    wait_muted(context, what);
    firmware.set_guard_limits(open, ramp_step);
    firmware.guard_action(GuardAction::kRelease);
    wait_unity(context, what);
    outcomes[offset] = swapped;
    return swapped;
  };

  // early in the build and after the acknowledge, then bisection between them
  int64_t low = 32 - to_request;
  int64_t high = to_ack - to_request + 4;
  bool low_swapped = run_case(low);
  bool high_swapped = run_case(high);
  checks().expect(!low_swapped && high_swapped, "guard_grant",
                  format("a trip %lld cycles into the build %s, one after the swap acknowledge %s",
                         static_cast<long long>(low + to_request), low_swapped ? "left the swap" : "rejected",
                         high_swapped ? "left the swap" : "rejected"));
  if (!low_swapped && high_swapped) {
    while (high - low > 1) {
      int64_t middle = low + (high - low) / 2;
      if (run_case(middle)) {
        high = middle;
      } else {
        low = middle;
      }
    }
    run_case(low - 1);
    run_case(high + 1);

    // one boundary: every offset up to it rejected, every one after it swapped
    std::string text;
    bool ordered = true;
    for (const auto& [offset, swapped] : outcomes) {
      text += format(" %+lld:%s", static_cast<long long>(offset), swapped ? "swap" : "GUARD");
      ordered &= swapped == (offset > low);
    }
    checks().expect(ordered, "guard_grant", "the outcomes do not change once across the build:" + text);
    checks().note(format("a peak trip armed up to %+lld cycles from the swap request rejects with GUARD and no swap, "
                         "from %+lld on the swap stands and the next iteration rejects with GUARD:%s",
                         static_cast<long long>(low), static_cast<long long>(high), text.c_str()));
  }

  firmware.guard_action(GuardAction::kDisable);
  checks().expect(adapt.checked_iteration(kMuHalf, 2), "adapt_end", "iteration after the trips failed");
  adapt.finish();
}

// mute during a capture
void mute_capture(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  enable_open_guard(context, 0x10);
  uint32_t settle = firmware.read(HMP_SETTLE);

  Kept before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "mute during a capture");
  if (reach_phase(context, HMP_PHASE_CAPTURE, "mute during a capture")) firmware.guard_action(GuardAction::kMute);
  RunEnd end = adapt.wait_end(kRunWatchdog);
  expect_reject(context, adapt, end, HMP_REJECT_GUARD, before, false, "mute during a capture");

  // run during the ramp up
  wait_muted(context, "mute during a capture");
  firmware.guard_action(GuardAction::kRelease);
  before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "run during the ramp");
  int64_t below = bench.cycle();
  int reads = 0;
  for (;;) {
    ApbResult guard = bench.apb(false, HMP_GUARD_STATUS, 0);
    if (guard.rdata & HMP_GUARD_STATUS_UNITY) break;
    below = guard.complete_cycle;
    uint32_t phase = phase_now(context);
    reads++;
    if (!checks().expect(phase == HMP_PHASE_WAIT, "adapt_phase",
                         format("PHASE %s while the guard gain ramps up, expected WAIT", phase_name(phase)))) {
      break;
    }
    if (bench.cycle() - below > 100000) break;
  }
  checks().expect(reads > 10, "scenario", format("the ramp was read only %d times", reads));
  if (reach_phase(context, HMP_PHASE_ALIGN, "run during the ramp")) {
    uint32_t stamp = firmware.read(HMP_CAPTURE_TS);
    uint64_t earliest = sample_at(context, below + settle);
    checks().expect(stamp >= earliest, "capture_ts",
                    format("CAPTURE_TS %u, but the gain was below unity in cycle %lld and SETTLE is %u (sample %llu)",
                           stamp, static_cast<long long>(below), settle, static_cast<unsigned long long>(earliest)));
  }
  abort_and_check(context, adapt, before, false, "abort after the ramp");

  // mute before the run
  firmware.guard_action(GuardAction::kMute);
  bench.run(200);
  before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "mute before the run");
  end = adapt.wait_end(kRunWatchdog);
  expect_reject(context, adapt, end, HMP_REJECT_GUARD, before, false, "mute before the run");

  // BUILD while muted
  CoefVector candidate = identity_vector(context);
  candidate[1].i = fixed(0.02);
  checks().expect(adapt.write_coef(HMP_VEC_NEW, candidate), "window", "c_new write while muted got PSLVERR");
  before = keep(context, adapt);
  checks().expect(adapt.start_build(), "build", "BUILD while muted got PSLVERR");
  end = adapt.wait_end(kBuildWatchdog);
  checks().expect(end.done && !end.rejected && end.swaps == 1, "build",
                  format("BUILD while muted: done %d, reject %d (%s), %d swap(s)", end.done, end.rejected,
                         reason_name(end.reason), end.swaps));
  expect_accepted(context, adapt, before, "BUILD while muted");
  release_guard(context, "mute before the run");
  adapt.finish();
}

// BUILD of a written c_new
void build_case(Context& context, Adapt& adapt, const CoefVector& candidate, uint32_t expected,
                const std::string& what) {
  Firmware& firmware = context.firmware;
  uint32_t bound = firmware.read(HMP_GAIN_BOUND);
  LutBuild model = adapt.horner(candidate, bound);
  checks().expect(model.reason == expected, "scenario",
                  format("%s: the specification's build gives %s for this c_new, the case needs %s", what.c_str(),
                         reason_name(model.reason), reason_name(expected)));
  Kept before = keep(context, adapt);
  checks().expect(adapt.write_coef(HMP_VEC_NEW, candidate), "window", what + ": c_new write got PSLVERR");
  if (!checks().expect(adapt.start_build(), "build", what + ": BUILD got PSLVERR")) return;
  uint32_t status = firmware.read(HMP_STATUS);
  uint32_t dpd = firmware.read(HMP_DPD_STATUS);
  if (status & HMP_STATUS_BUILD_BUSY) {
    checks().expect(HMP_DPD_STATUS_LAST_REJECT(dpd) == HMP_REJECT_NONE, "reject_reason",
                    format("%s: DPD_STATUS 0x%08x during the build, expected LAST_REJECT NONE", what.c_str(), dpd));
    uint32_t phase = phase_now(context);
    checks().expect(phase != HMP_PHASE_IDLE, "adapt_phase", what + ": PHASE IDLE during a build");
  }
  RunEnd end = adapt.wait_end(kBuildWatchdog);
  if (expected == HMP_REJECT_NONE) {
    checks().expect(end.done && !end.rejected && end.swaps == 1, "build",
                    format("%s: done %d, reject %d (%s), %d swap(s), expected a pass and one swap", what.c_str(),
                           end.done, end.rejected, reason_name(end.reason), end.swaps));
    expect_idle(context, what);
    expect_accepted(context, adapt, before, what);
    expect_vector(adapt.read_coef(HMP_VEC_CUR), candidate, "c_cur", what + ", c_cur after a passing BUILD");
  } else {
    expect_reject(context, adapt, end, expected, before, true, what);
    firmware.write_refused(HMP_DPD_CTRL, HMP_DPD_ENABLE | HMP_DPD_LUT_SWAP, what + ", LUT_SWAP of the stale shadow");
  }
  expect_vector(adapt.read_coef(HMP_VEC_NEW), candidate, "c_new", what + ", c_new after the BUILD");
  uint32_t cycles = firmware.read(HMP_CYCLES_BUILD);
  checks().note(format("%s: CYCLES_BUILD %u", what.c_str(), cycles));
}

// LUT overflow
void lut_overflow(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  int depth = context.params.mem_depth;
  context.firmware.write(HMP_GAIN_BOUND, 0x8000);
  CoefVector identity = identity_vector(context);

  // constant branches of opposite sign
  CoefVector candidate = identity;
  candidate[4 * 1 + 0].i = fixed(2.5);
  candidate[4 * 2 + 0].i = fixed(-2.5);
  build_case(context, adapt, candidate, HMP_REJECT_LUT_OVERFLOW, "opposite constant branches");

  // partial load of a stale shadow
  context.firmware.write(HMP_LUT_ENTRY(0, 0), HMP_IQ(hmp::kLutUnity, 0));
  context.firmware.write_refused(HMP_DPD_CTRL, HMP_DPD_ENABLE | HMP_DPD_LUT_SWAP,
                                 "LUT_SWAP after a rejected build and one shadow write");

  // top of the grid only
  candidate = identity;
  candidate[4 * 1 + 0].i = fixed(1.0);
  candidate[4 * 1 + 1].i = fixed(1.5);
  candidate[4 * 2 + 0].i = fixed(-1.0);
  candidate[4 * 2 + 1].i = fixed(-1.5);
  build_case(context, adapt, candidate, HMP_REJECT_LUT_OVERFLOW, "diagonal branches over the format at the top");
  candidate = identity;
  candidate[4 * depth + 0].q = fixed(2.2);
  candidate[4 * (depth + 1) + 0].q = fixed(-2.2);
  build_case(context, adapt, candidate, HMP_REJECT_LUT_OVERFLOW, "cross-term branches over the format at the top");

  // rounding edges
  candidate = identity;
  candidate[4 * 1 + 0].i = 33552383;
  candidate[4 * 2 + 0].i = -33552383;
  build_case(context, adapt, candidate, HMP_REJECT_NONE, "entries 8191 and -8191");
  candidate[4 * 1 + 0].i = 33552384;
  candidate[4 * 2 + 0].i = -33554432;
  build_case(context, adapt, candidate, HMP_REJECT_LUT_OVERFLOW, "entry 8191.5 rounded to 8192");
  candidate = identity;
  candidate[4 * 1 + 0].i = -33556480;
  candidate[4 * 2 + 0].i = 33552383;
  build_case(context, adapt, candidate, HMP_REJECT_NONE, "entry -8192");
  candidate[4 * 1 + 0].i = -33556481;
  build_case(context, adapt, candidate, HMP_REJECT_LUT_OVERFLOW, "entry -8192.5 rounded to -8193");

  // APB load and swap
  context.firmware.clear_irq(HMP_IRQ_SWAP_DONE);
  context.firmware.load_lut(adapt.shadow());
  context.firmware.lut_swap();
  adapt.finish();
}

// gain bound
void gain_bound(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  firmware.write(HMP_GAIN_BOUND, 0x8000);
  CoefVector identity = identity_vector(context);

  CoefVector candidate = identity;
  candidate[0].i = fixed(1.5);
  candidate[4].i = fixed(0.75);
  build_case(context, adapt, candidate, HMP_REJECT_GAIN_BOUND, "gain 2.25 against 2");

  candidate = identity;
  candidate[4].i = fixed(1.0);
  build_case(context, adapt, candidate, HMP_REJECT_NONE, "gain exactly at the bound");
  candidate[4].i += 1 << (24 - hmp::kLutFrac);
  build_case(context, adapt, candidate, HMP_REJECT_GAIN_BOUND, "gain one LSB over the bound");

  candidate = identity;
  candidate[0] = Coef{fixed(1.2), fixed(1.2)};
  build_case(context, adapt, candidate, HMP_REJECT_NONE, "complex gain 1.70");
  candidate[0] = Coef{fixed(1.5), fixed(1.5)};
  build_case(context, adapt, candidate, HMP_REJECT_GAIN_BOUND, "complex gain 2.12");

  // bound of one
  firmware.write(HMP_GAIN_BOUND, 0x4000);
  build_case(context, adapt, identity, HMP_REJECT_NONE, "identity at a bound of 1");
  candidate = identity;
  candidate[1].i = fixed(0.01);
  build_case(context, adapt, candidate, HMP_REJECT_GAIN_BOUND, "rising gain at a bound of 1");
  firmware.write(HMP_GAIN_BOUND, 0x8000);
  build_case(context, adapt, identity, HMP_REJECT_NONE, "identity again");
  adapt.finish();
}

// rejected BUILD, then an update
void build_reject_then_adapt(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "first iteration failed");
  CoefVector accepted = adapt.read_coef(HMP_VEC_CUR);

  CoefVector rejected = accepted;
  rejected[0].i = fixed(1.5);
  rejected[4].i = fixed(1.0);
  context.firmware.write(HMP_GAIN_BOUND, 0x8000);
  build_case(context, adapt, rejected, HMP_REJECT_GAIN_BOUND, "BUILD over the gain bound");
  context.firmware.write(HMP_GAIN_BOUND, setup.gain_bound);
  expect_vector(adapt.read_coef(HMP_VEC_CUR), accepted, "c_cur", "c_cur after the rejected BUILD");

  Kept before = keep(context, adapt);
  start_run(adapt, 1, kMuHalf, "update after the rejected BUILD");
  RunEnd end = adapt.wait_end(kRunWatchdog);
  checks().expect(end.done && !end.rejected && end.iterations == 1 && end.swaps == 1, "adapt_end",
                  format("update after the rejected BUILD: done %d, reject %d (%s), %d iteration(s), %d swap(s)",
                         end.done, end.rejected, reason_name(end.reason), end.iterations, end.swaps));
  CoefVector solution = adapt.read_coef(HMP_VEC_LS);
  CoefVector candidate = adapt.read_coef(HMP_VEC_NEW);
  CoefVector expected = Adapt::damped(accepted, solution, kMuHalf);
  expect_vector(candidate, expected, "damped_update",
                "c_new against c_cur + ((c_ls - c_cur) MU) >> 15 of the read values");
  checks().expect(vector_difference(Adapt::damped(rejected, solution, kMuHalf), expected) != "", "scenario",
                  "the rejected c_new gives the same update, so the case does not tell them apart");
  expect_accepted(context, adapt, before, "update after the rejected BUILD");
  adapt.finish();
}

// tone capture
void constant_envelope(Context& context) {
  Adapt adapt(context);
  adapt.start(tone_setup());
  Firmware& firmware = context.firmware;
  firmware.write(HMP_SOLVE_CTRL, kSolveDefault);

  // DC removal is off, because a frozen estimate of a tone's DC would put a ripple on the envelope.
  firmware.write(HMP_OBS_CTRL, HMP_OBS_DC_SHIFT(12));
  context.bench.carrier[0].set_source(tone(8000.0, 128, 65536));
  adapt.run(20000);
  Kept before = keep(context, adapt);
  CoefVector candidate = adapt.read_coef(HMP_VEC_NEW);
  CoefVector solution = adapt.read_coef(HMP_VEC_LS);
  start_run(adapt, 1, kMuHalf, "constant envelope");
  RunEnd end = adapt.wait_end(kRunWatchdog);
  AlignReport report = adapt.align();
  checks().note(format("constant envelope: integer delay %d, fraction %d, rows %d to %d, CAPTURE_POWER %u",
                       report.integer, report.fraction, report.n_first, report.n_last, report.capture_power));
  expect_reject(context, adapt, end, HMP_REJECT_PIVOT, before, false, "constant envelope");
  expect_vector(adapt.read_coef(HMP_VEC_NEW), candidate, "c_new", "c_new after the PIVOT reject");
  expect_vector(adapt.read_coef(HMP_VEC_LS), solution, "c_ls", "c_ls after the PIVOT reject");

  // noise traffic
  firmware.write(HMP_OBS_CTRL, 0x110);
  context.bench.carrier[0].set_source(noise_carrier(65536, -13.0, context.options.seed * 101 + 7));
  adapt.run(20000);
  checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "iteration on noise after the PIVOT reject failed");
  adapt.finish();
}

// Gram and cross-vector words of the specification's scaled basis on an aligned capture
struct GramFigures {
  int64_t peak = 0;
  uint32_t prescale = 0;
  int rows = 0;
  double diagonal_low = 0.0;  // log2 of the smallest and largest diagonal word
  double diagonal_high = 0.0;
  double entry_high = 0.0;    // log2 of the largest component of any Gram word
  double cross_high = 0.0;    // log2 of the largest component of any cross-vector word
  double pivot_ratio = 0.0;   // smallest pivot of the loaded G~ over its loading term, NaN if not positive definite
  bool out_of_range = false;  // a running sum or a rounded word beyond the range the specification gives
};

GramFigures gram_figures(const Context& context, const std::vector<hmp::Iq>& y, const std::vector<hmp::Iq>& v,
                         int n_first, int n_last, int lambda) {
  const int depth = context.params.mem_depth;
  const int columns = 8 * depth;
  GramFigures figures;
  for (int n = n_first; n <= n_last; n++) {
    figures.peak = std::max<int64_t>(figures.peak, hmp::magnitude(y[static_cast<size_t>(n)]));
  }
  const hmp::BasisScale scale = hmp::basis_scale(figures.peak);
  figures.prescale = hmp::basis_prescale(scale);
  std::vector<std::array<int64_t, hmp::kBasisPowers>> powers(y.size());
  for (size_t n = 0; n < y.size(); n++) powers[n] = hmp::basis_powers(hmp::magnitude(y[n]), scale.length);

  // rows with n - M >= n_first and n <= n_last, each Gram product rounded by 4 - e_pq and its sum by e_pq
  std::vector<hmp::BasisWord> gram(static_cast<size_t>(columns * columns));
  std::vector<hmp::BasisWord> cross(static_cast<size_t>(columns));
  std::vector<int> exponent(static_cast<size_t>(columns * columns));
  auto column_power = [depth](int column) { return column / 4 < depth ? column % 4 : column % 4 + 1; };
  for (int p = 0; p < columns; p++) {
    for (int q = p; q < columns; q++) {
      exponent[static_cast<size_t>(p * columns + q)] = hmp::gram_exponent(scale, column_power(p), column_power(q));
    }
  }
  std::vector<std::array<int64_t, 2>> row(static_cast<size_t>(columns));
  for (int n = std::max(n_first + depth, depth); n <= n_last; n++) {
    figures.rows++;
    for (int column = 0; column < columns; column++) {
      int branch = column / 4;
      int order = column % 4;
      bool diagonal = branch < depth;
      const hmp::Iq& sample = y[static_cast<size_t>(diagonal ? n - branch : n)];
      int power = diagonal ? order : order + 1;
      int64_t rho = powers[static_cast<size_t>(diagonal ? n - branch : n - (branch - depth) - 1)][power];
      row[column] = {hmp::basis_component(sample.i, rho, scale.shift[power]),
                     hmp::basis_component(sample.q, rho, scale.shift[power])};
    }
    const hmp::Iq& reference = v[static_cast<size_t>(n)];
    for (int p = 0; p < columns; p++) {
      const auto& a = row[p];
      for (int q = p; q < columns; q++) {
        const auto& b = row[q];
        const size_t word = static_cast<size_t>(p * columns + q);
        gram[word].add(hmp::basis_product(a[0], a[1], b[0], b[1]), hmp::kGramRound - exponent[word]);
      }
      cross[p].add(hmp::basis_product(a[0], a[1], reference.i, reference.q));
    }
  }

  auto bits = [](int64_t value) { return std::log2(std::max<double>(1.0, std::fabs(static_cast<double>(value)))); };
  Eigen::MatrixXcd loaded(columns, columns);
  figures.diagonal_low = INFINITY;
  for (int p = 0; p < columns; p++) {
    for (int q = p; q < columns; q++) {
      const size_t index = static_cast<size_t>(p * columns + q);
      const hmp::BasisWord& sum = gram[index];
      figures.out_of_range |= sum.out_of_range(exponent[index]);
      const hmp::BasisTerm word = sum.gram_word(exponent[index]);
      figures.entry_high = std::max({figures.entry_high, bits(word.re), bits(word.im)});
      loaded(p, q) = std::complex<double>(static_cast<double>(word.re), static_cast<double>(word.im));
      loaded(q, p) = std::conj(loaded(p, q));
    }
    const size_t index = static_cast<size_t>(p * columns + p);
    const double diagonal = bits(gram[index].gram_word(exponent[index]).re);
    figures.diagonal_low = std::min(figures.diagonal_low, diagonal);
    figures.diagonal_high = std::max(figures.diagonal_high, diagonal);
    figures.out_of_range |= cross[p].out_of_range(hmp::kCrossRound);
    const hmp::BasisTerm word = cross[p].cross_word();
    figures.cross_high = std::max({figures.cross_high, bits(word.re), bits(word.im)});
  }

  // the pivots of L D L^H are the squared diagonal of the Cholesky factor
  Eigen::VectorXd loading = loaded.diagonal().real() * std::ldexp(1.0, -lambda);
  loaded.diagonal().real() += loading;
  Eigen::LLT<Eigen::MatrixXcd> factor(loaded);
  figures.pivot_ratio = NAN;
  if (factor.info() == Eigen::Success && loading.minCoeff() > 0.0) {
    Eigen::MatrixXcd lower = factor.matrixL();
    figures.pivot_ratio = INFINITY;
    for (int p = 0; p < columns; p++) {
      figures.pivot_ratio = std::min(figures.pivot_ratio, std::norm(lower(p, p)) / loading(p));
    }
  }
  return figures;
}

std::string gram_text(const GramFigures& figures) {
  return format("R %lld, PRESCALE 0x%05x, %d rows, diagonal Gram words 2^%.3f to 2^%.3f, largest Gram component "
                "2^%.3f, largest cross-vector component 2^%.3f, smallest loaded pivot %.4g times its loading term",
                static_cast<long long>(figures.peak), figures.prescale, figures.rows, figures.diagonal_low,
                figures.diagonal_high, figures.entry_high, figures.cross_high, figures.pivot_ratio);
}

// Capture whose envelope stays at its peak except for short dips, so the scaled basis stays near its full 20-bit
// range on nearly every row of a 4,096-sample capture and the Gram words come close to their bound. At the default
// SOLVE_CTRL the nearly collinear orders reject with PIVOT. With PIVOT_LOG2 0 the limit is the loading term itself,
// which the loaded pivots of a positive semidefinite matrix never go below, so the same capture is solved and its
// coefficients are checked against lstsq.
void full_range_envelope(Context& context) {
  const hmp::Params& params = context.params;
  if (!checks().expect(params.capture_len == 4096, "options", "full_range_envelope needs a capture of 4,096 samples")) {
    return;
  }
  Adapt adapt(context);
  adapt.start(tone_setup());
  Firmware& firmware = context.firmware;

  // DC removal off, as in constant_envelope
  firmware.write(HMP_OBS_CTRL, HMP_OBS_DC_SHIFT(12));
  context.bench.carrier[0].set_source(dipped_envelope(kFullRangeAmplitude, context.options.seed * 101 + 9, 1 << 20));
  adapt.run(20000);

  auto figures_now = [&](int lambda) {
    uint32_t range = firmware.read(HMP_ALIGN_RANGE);
    return gram_figures(context, adapt.read_capture(true), adapt.read_capture(false),
                        static_cast<int>(HMP_ALIGN_N_FIRST(range)), static_cast<int>(HMP_ALIGN_N_LAST(range)), lambda);
  };
  auto expect_full_range = [&](const GramFigures& figures, const std::string& what) {
    AlignReport report = adapt.align();
    double delay = report.integer + report.fraction / 32768.0;
    checks().note(format("%s: ALIGN_DELAY %.3f (bench %.3f), ", what.c_str(), delay,
                         adapt.loop_delay() - adapt.obs_delay()) +
                  gram_text(figures));
    checks().expect(!figures.out_of_range, "scenario",
                    what + ": a running sum or a rounded Gram or cross-vector word of the specified basis leaves "
                           "the range the specification gives");
    checks().expect(figures.rows >= 4000 && figures.diagonal_low >= 45.0, "scenario",
                    format("%s: %d rows and diagonal Gram words from 2^%.3f, the case needs every diagonal word at "
                           "2^45 or more",
                           what.c_str(), figures.rows, figures.diagonal_low));
  };

  // default SOLVE_CTRL
  std::string what = "full-range envelope at LAMBDA 14, PIVOT_LOG2 1";
  firmware.write(HMP_SOLVE_CTRL, kSolveDefault);
  Kept before = keep(context, adapt);
  CoefVector candidate = adapt.read_coef(HMP_VEC_NEW);
  CoefVector solution = adapt.read_coef(HMP_VEC_LS);
  if (!start_run(adapt, 1, kMuHalf, what)) return;
  RunEnd end = adapt.wait_end(kRunWatchdog);
  GramFigures figures = figures_now(HMP_SOLVE_LAMBDA_DEFAULT);
  expect_full_range(figures, what);
  checks().expect(figures.pivot_ratio < 1.8, "scenario",
                  format("%s: smallest loaded pivot %.4g times its loading term, the case needs it well below the "
                         "PIVOT_FACTOR of 2",
                         what.c_str(), figures.pivot_ratio));
  expect_reject(context, adapt, end, HMP_REJECT_PIVOT, before, false, what);
  expect_vector(adapt.read_coef(HMP_VEC_NEW), candidate, "c_new", what + ", c_new after the PIVOT reject");
  expect_vector(adapt.read_coef(HMP_VEC_LS), solution, "c_ls", what + ", c_ls after the PIVOT reject");

  // PIVOT_LOG2 0
  what = "full-range envelope at LAMBDA 14, PIVOT_LOG2 0";
  firmware.write(HMP_SOLVE_CTRL, HMP_SOLVE_LAMBDA(HMP_SOLVE_LAMBDA_DEFAULT) | HMP_SOLVE_PIVOT_LOG2(0));
  CoefVector current = adapt.read_coef(HMP_VEC_CUR);
  bool solved = adapt.checked_iteration(kMuHalf, 1);
  checks().expect(solved, "adapt_end", what + ": iteration failed");
  figures = figures_now(HMP_SOLVE_LAMBDA_DEFAULT);
  expect_full_range(figures, what);
  checks().expect(figures.pivot_ratio > 1.01, "scenario",
                  format("%s: smallest loaded pivot %.4g times its loading term, too close to PIVOT_FACTOR 1 to "
                         "decide",
                         what.c_str(), figures.pivot_ratio));

  // the model's solution of the same capture must fit the coefficient format and pass the LUT build
  uint32_t range = firmware.read(HMP_ALIGN_RANGE);
  int n_first = static_cast<int>(HMP_ALIGN_N_FIRST(range));
  int n_last = static_cast<int>(HMP_ALIGN_N_LAST(range));
  std::vector<hmp::Iq> observation = adapt.read_capture(true);
  std::vector<hmp::Iq> reference = adapt.read_capture(false);
  std::vector<std::complex<double>> y(observation.size());
  std::vector<std::complex<double>> v(reference.size());
  for (size_t n = 0; n < y.size(); n++) {
    y[n] = std::complex<double>(observation[n].i, observation[n].q);
    v[n] = std::complex<double>(reference[n].i, reference[n].q);
  }
  hmp::DpdCoefficients fit =
      hmp::regularized_fit(params, y, v, static_cast<size_t>(std::max(n_first + params.mem_depth, params.mem_depth)),
                           static_cast<size_t>(n_last), HMP_SOLVE_LAMBDA_DEFAULT);
  CoefVector model(fit.size());
  double largest = 0.0;
  for (size_t index = 0; index < fit.size(); index++) {
    largest = std::max({largest, std::fabs(fit[index].real()), std::fabs(fit[index].imag())});
    model[index] = Coef{static_cast<int32_t>(std::lround(std::clamp(fit[index].real(), -127.0, 127.0) * kOne)),
                        static_cast<int32_t>(std::lround(std::clamp(fit[index].imag(), -127.0, 127.0) * kOne))};
  }
  CoefVector next = Adapt::damped(current, model, kMuHalf);
  LutBuild build = adapt.horner(next, firmware.read(HMP_GAIN_BOUND) & 0x3FFFFu, figures.peak);
  checks().note(format("%s: largest component of the model's solution %.4f, its LUT build %s", what.c_str(), largest,
                       reason_name(build.reason)));
  checks().expect(largest < 64.0 && !next.empty() && build.reason == HMP_REJECT_NONE, "scenario",
                  format("%s: the model's solution (largest component %.4f) and its build (%s) do not give an "
                         "accepted iteration",
                         what.c_str(), largest, reason_name(build.reason)));

  firmware.write(HMP_SOLVE_CTRL, kSolveDefault);
  adapt.run(20000);
  adapt.finish();
}

// least-squares solution outside the coefficient format
void coef_range(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  // The PA model compresses relative to the drive, so 30 dB below the usual drive the inverse is the same curve
  // over a capture peak about 30 times smaller, and its higher orders need coefficients far beyond 128.
  setup.rms_dbfs = -40.0;
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  firmware.write(HMP_SILENT_LIMIT, 0);
  adapt.run(20000);

  // LAMBDA 0 needs PIVOT_LOG2 0, because its loaded pivots never reach twice the loading term
  const std::array<std::pair<uint32_t, uint32_t>, 2> settings = {
      {{HMP_SOLVE_LAMBDA_DEFAULT, HMP_SOLVE_PIVOT_LOG2_DEFAULT}, {0u, 0u}}};
  int number = 0;
  for (const auto& [lambda, pivot] : settings) {
    std::string what = format("capture at %.0f dBFS, LAMBDA %u, PIVOT_LOG2 %u", setup.rms_dbfs, lambda, pivot);
    firmware.write(HMP_SOLVE_CTRL, HMP_SOLVE_LAMBDA(lambda) | HMP_SOLVE_PIVOT_LOG2(pivot));
    Kept before = keep(context, adapt);
    CoefVector candidate = adapt.read_coef(HMP_VEC_NEW);
    CoefVector solution = adapt.read_coef(HMP_VEC_LS);
    // ADAPT_REJECT alone drives irq
    uint32_t enabled = firmware.irq_enable;
    firmware.write(HMP_IRQ_ENABLE, HMP_IRQ_ADAPT_REJECT);
    firmware.irq_enable = HMP_IRQ_ADAPT_REJECT;
    firmware.clear_irq(0x3FF);
    context.bench.step();
    bool early = context.bench.irq_now();
    if (!start_run(adapt, 1, kMuHalf, what)) break;
    bool pin = false;
    int64_t started = context.bench.cycle();
    while (context.bench.cycle() - started < kRunWatchdog) {
      early |= context.bench.irq_now() && !(firmware.read(HMP_IRQ_STATUS) & HMP_IRQ_ADAPT_REJECT);
      if (firmware.read(HMP_IRQ_STATUS) & HMP_IRQ_ADAPT_REJECT) {
        pin = context.bench.irq_now();
        break;
      }
      context.bench.run(1000);
    }
    RunEnd end = adapt.wait_end(kRunWatchdog);
    firmware.write(HMP_IRQ_ENABLE, enabled);
    firmware.irq_enable = enabled;
    checks().expect(!early, "irq", what + ": irq high before ADAPT_REJECT, with only ADAPT_REJECT enabled");

    // the reason and every vector
    int prediction = adapt.predict_coef_range(++number, end.rejected && end.reason == HMP_REJECT_COEF_RANGE);
    checks().expect(prediction == 1, "scenario",
                    format("%s: COEF_RANGE prediction %d, the case needs a solution outside the format by more "
                           "than the coefficient bound",
                           what.c_str(), prediction));
    checks().expect(pin || end.timeout, "irq", what + ": irq low while ADAPT_REJECT is set and enabled");
    expect_reject(context, adapt, end, HMP_REJECT_COEF_RANGE, before, false, what);
    uint32_t status = firmware.read(HMP_DPD_STATUS);
    checks().expect(HMP_DPD_STATUS_LAST_REJECT(status) == HMP_REJECT_COEF_RANGE, "reject_reason",
                    format("%s: DPD_STATUS 0x%08x after the reject, expected LAST_REJECT COEF_RANGE", what.c_str(),
                           status));
    expect_vector(adapt.read_coef(HMP_VEC_NEW), candidate, "c_new", what + ", c_new after the COEF_RANGE reject");
    expect_vector(adapt.read_coef(HMP_VEC_LS), solution, "c_ls", what + ", c_ls after the COEF_RANGE reject");
    checks().expect(adapt.iteration() == 0, "adapt_status",
                    format("%s: ADAPT_STATUS.ITERATION %d after a rejected first iteration", what.c_str(),
                           adapt.iteration()));
  }
  firmware.write(HMP_SOLVE_CTRL, kSolveDefault);

  // the DAC stream, checked bit for bit at finish, stays on the identity bank throughout
  adapt.run(20000);
  adapt.finish();
}

// wideband capture without CFR
void wideband_capture(Context& context) {
  const Options& options = context.options;
  if (!checks().expect(options.adapt <= 1, "options", "wideband_capture runs one iteration, --adapt 1 or none")) {
    return;
  }
  Adapt adapt(context);
  AdaptSetup setup;
  setup.cfr = false;
  setup.identity = AdaptSetup::Identity::kNone;
  setup.occupied_hz = 0.55 * hmp::kCarrierRate;
  setup.rms_dbfs = 20.0 * std::log10(9000.0 / 32767.0);
  setup.backoff_db = options.backoff_db;

  // observation path under the seed, OBS_DELAY within 16 samples of the loop delay
  std::mt19937_64 random(options.seed * 31 + 5);
  std::uniform_int_distribution<int> delay(24, 59);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_int_distribution<int> lag(-16, 16);
  setup.obs.delay = delay(random);
  setup.obs.fraction = 0.1 + 0.8 * unit(random);
  setup.obs.dc_offset = std::polar(200.0 + 200.0 * unit(random), 2.0 * M_PI * unit(random));
  setup.obs.noise_rms = 0.5;
  setup.obs.seed = options.seed * 13 + 1;
  setup.residual_lag = lag(random);
  if (!adapt.start(setup)) return;

  Firmware& firmware = context.firmware;
  uint32_t lambda = options.lambda >= 0 ? static_cast<uint32_t>(options.lambda) : HMP_SOLVE_LAMBDA_DEFAULT;
  firmware.write(HMP_SOLVE_CTRL, HMP_SOLVE_LAMBDA(lambda) | HMP_SOLVE_PIVOT_LOG2(HMP_SOLVE_PIVOT_LOG2_DEFAULT));
  adapt.run(20000);
  std::string what = format("wideband capture at LAMBDA %u", lambda);
  checks().expect(adapt.checked_iteration(kMuQuarter, 1), "adapt_end", what + ": iteration failed");
  if (!adapt.iterations().empty()) {
    const Adapt::Iteration& iteration = adapt.iterations().back();
    checks().note(format("%s: coefficient error %.2f dB against the regularized lstsq solution%s", what.c_str(),
                         iteration.coef_error_db, iteration.coef_checked ? "" : " (not checked)"));
  }
  adapt.run(20000);
  adapt.finish();
}

// residual lag after OBS_DELAY
double set_lag(Adapt& adapt, hmp::ObsConfig& config, int lag, double fraction) {
  config.fraction = fraction;
  adapt.obs_config(config);
  double residual = adapt.loop_delay() - adapt.obs_delay();
  config.delay += lag - static_cast<int>(std::lround(residual - fraction));
  checks().expect(config.delay >= 16, "scenario",
                  format("observation delay %d for lag %d is below 16", config.delay, lag));
  adapt.obs_config(config);
  return adapt.loop_delay() - adapt.obs_delay();
}

// rows whose Farrow taps lie in the capture
void expect_rows(const Context& context, const AlignReport& report, const std::string& what) {
  int length = context.params.capture_len;
  int base = report.fraction >= 0 ? report.integer : report.integer - 1;
  int first = std::max(0, 3 - base);
  int last = std::min(length - 1, length - 5 - base);
  checks().expect(report.n_first == first && report.n_last == last, "align_rows",
                  format("%s: ALIGN_RANGE %d to %d at delay %d and fraction %d, expected %d to %d", what.c_str(),
                         report.n_first, report.n_last, report.integer, report.fraction, first, last));
}

int envelope(const hmp::Iq& sample) {
  int high = std::max(std::abs(sample.i), std::abs(sample.q));
  int low = std::min(std::abs(sample.i), std::abs(sample.q));
  return high + low / 4 + low / 8;
}

// lag search on the captures left by an ALIGN_RANGE reject
int integer_delay(Adapt& adapt, int length) {
  std::vector<hmp::Iq> reference = adapt.read_capture(false);
  std::vector<hmp::Iq> observation = adapt.read_capture(true);
  std::vector<int64_t> e_v(static_cast<size_t>(length));
  std::vector<int64_t> e_y(static_cast<size_t>(length));
  for (int n = 0; n < length; n++) {
    e_v[n] = envelope(reference[n]) / 16;
    e_y[n] = envelope(observation[n]) / 4;
  }
  int best = -64;
  int64_t peak = -1;
  for (int lag = -64; lag <= 64; lag++) {
    int64_t sum = 0;
    for (int m = 64; m <= length - 65; m++) sum += e_v[m] * e_y[m + lag];
    if (sum > peak) {
      peak = sum;
      best = lag;
    }
  }
  return best;
}

void range_rejects(Context& context, Adapt& adapt, hmp::ObsConfig& config) {
  const int lags[] = {64, -65, 66, -66};
  for (int lag : lags) {
    std::string what = format("residual lag %d", lag);
    double residual = set_lag(adapt, config, lag, 0.0);
    adapt.run(2000);
    Kept before = keep(context, adapt);
    AlignReport prior = adapt.align();
    start_run(adapt, 1, kMuHalf, what);
    RunEnd end = adapt.wait_end(kRunWatchdog);
    expect_reject(context, adapt, end, HMP_REJECT_ALIGN_RANGE, before, false, what);
    AlignReport report = adapt.align();
    int edge = lag > 0 ? 64 : -64;
    int search = end.rejected ? integer_delay(adapt, context.params.capture_len) : edge;
    checks().expect(report.integer == edge && search == edge, "align_delay",
                    format("%s (%.2f samples): ALIGN_DELAY integer %d after the run, the lag search on the captures "
                           "gives %d, expected %d",
                           what.c_str(), residual, report.integer, search, edge));
    checks().expect(report.fraction == prior.fraction && report.gain == prior.gain &&
                        report.n_first == prior.n_first && report.n_last == prior.n_last,
                    "align_delay",
                    format("%s: fraction, gain or range changed by an ALIGN_RANGE reject (range %d to %d, before %d "
                           "to %d)",
                           what.c_str(), report.n_first, report.n_last, prior.n_first, prior.n_last));
  }
}

// capture edges
void capture_edges(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  setup.obs.delay = 100;
  adapt.start(setup);
  hmp::ObsConfig config = setup.obs;

  const int lags[] = {0, 60, -60};
  int number = 1;
  for (int lag : lags) {
    std::string what = format("residual lag %d", lag);
    double residual = set_lag(adapt, config, lag, 0.3);
    adapt.run(2000);
    checks().expect(adapt.checked_iteration(kMuHalf, number++), "adapt_end", what + ": iteration failed");
    if (adapt.iterations().empty()) continue;
    const Adapt::Iteration& iteration = adapt.iterations().back();
    const AlignReport& report = iteration.align;
    double found = report.integer + report.fraction / 32768.0;
    int nearest = static_cast<int>(std::lround(residual));
    checks().expect(std::fabs(found - residual) <= 0.5 && std::abs(report.integer - nearest) <= 1, "align_delay",
                    format("%s: ALIGN_DELAY %d + %.3f, the observation lags the reference by %.2f samples",
                           what.c_str(), report.integer, report.fraction / 32768.0, residual));
    expect_rows(context, report, what);
    checks().expect(iteration.coef_checked && iteration.coef_error_db <= -40.0, "coefficients",
                    format("%s: coefficient error %.1f dB against the reference on the same rows%s", what.c_str(),
                           iteration.coef_error_db, iteration.coef_checked ? "" : " (not checked)"));
  }
  range_rejects(context, adapt, config);
  adapt.finish();
}

// alignment range
void align_range(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  setup.obs.delay = 100;
  adapt.start(setup);
  hmp::ObsConfig config = setup.obs;
  range_rejects(context, adapt, config);
  adapt.finish();
}

// phase cycles
void phase_cycles(Context& context) {
  if (!default_build(context, "phase_cycles")) return;
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  uint32_t settle = firmware.read(HMP_SETTLE);
  uint32_t delay = firmware.read(HMP_OBS_DELAY);

  Kept before = keep(context, adapt);
  Timeline timeline = polled_run(context, adapt, 1, kMuHalf, "budget iteration");
  checks().expect(timeline.end.done && timeline.end.iterations == 1, "adapt_end",
                  format("budget iteration: done %d, reject %d (%s)", timeline.end.done, timeline.end.rejected,
                         reason_name(timeline.end.reason)));
  expect_accepted(context, adapt, before, "budget iteration");
  PhaseCycles cycles = adapt.cycles();

  struct Phase {
    const char* name;
    uint32_t counted;
    uint32_t budget;
    int64_t polled;
  };
  auto span = [&](uint32_t from, uint32_t to) -> int64_t {
    int64_t start = timeline.first[from];
    int64_t end = to < 8 ? timeline.first[to] : timeline.last[HMP_PHASE_SWAP];
    return start >= 0 && end >= 0 ? end - start : -1;
  };
  const Phase phases[] = {
      {"wait", cycles.wait, settle + kHandshake, span(HMP_PHASE_WAIT, HMP_PHASE_CAPTURE)},
      {"capture", cycles.capture, kBudgetCapture + delay / 2 + kHandshake, span(HMP_PHASE_CAPTURE, HMP_PHASE_ALIGN)},
      {"alignment", cycles.align, kBudgetAlign, span(HMP_PHASE_ALIGN, HMP_PHASE_ACCUM)},
      {"accumulation", cycles.accum, kBudgetAccum, span(HMP_PHASE_ACCUM, HMP_PHASE_SOLVE)},
      {"solve", cycles.solve, kBudgetSolve, span(HMP_PHASE_SOLVE, HMP_PHASE_BUILD)},
      {"build", cycles.build, kBudgetBuild, span(HMP_PHASE_BUILD, 8)},
  };
  uint64_t sum = 0;
  for (const auto& phase : phases) {
    checks().note(format("%s: %u cycles counted, %lld read by polling, budget %u", phase.name, phase.counted,
                         static_cast<long long>(phase.polled), phase.budget));
    checks().expect(phase.counted > 0 && phase.counted <= phase.budget, "budget",
                    format("%s took %u cycles, the budget is %u", phase.name, phase.counted, phase.budget));
    checks().expect(phase.polled >= 0 && std::llabs(phase.polled - static_cast<int64_t>(phase.counted)) <= 8, "cycles",
                    format("%s: CYCLES reads %u, the phase was read for %lld cycles", phase.name, phase.counted,
                           static_cast<long long>(phase.polled)));
    sum += phase.counted;
  }
  uint64_t active = sum - cycles.wait;
  checks().note(format("iteration: %u cycles counted, phases sum to %llu, budget %u", cycles.iteration,
                       static_cast<unsigned long long>(sum), kBudgetIteration));
  checks().expect(cycles.iteration <= kBudgetIteration, "budget",
                  format("iteration took %u cycles, the target is %u", cycles.iteration, kBudgetIteration));
  checks().expect(cycles.iteration >= active && cycles.iteration <= sum + kBudgetSequencing, "cycles",
                  format("CYCLES_ITER %u against the phases, %llu without the wait and %llu with it", cycles.iteration,
                         static_cast<unsigned long long>(active), static_cast<unsigned long long>(sum)));
  adapt.finish();
}

// BUILD placed so that its swap lands on the pair of a commit marker; a first BUILD and a first commit
// measure the cycles from the BUILD write to the first new pair and from the arming edge to the marked pair
void build_at_commit(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  CoefVector candidate = identity_vector(context);

  candidate[4].i = fixed(0.01);
  checks().expect(adapt.write_coef(HMP_VEC_NEW, candidate), "window", "c_new write got PSLVERR");
  int64_t called = bench.cycle();
  checks().expect(adapt.start_build(), "build", "first BUILD got PSLVERR");
  RunEnd end = adapt.wait_end(kBuildWatchdog);
  checks().expect(end.done && end.swaps == 1, "build", "the first BUILD did not swap");
  uint32_t stamp = firmware.read(HMP_SWAP_TS);
  int64_t build_lead = bench.act.beat_cycle[stamp / 2] - called;

  firmware.set_gain_out(26000);
  int64_t edge = bench.next_strobe_pattern_edge(bench.cycle() + 4);
  size_t marks = bench.act.marks.size();
  firmware.commit(true);
  while (bench.act.marks.size() == marks) bench.step();
  int64_t commit_lead = bench.act.beat_cycle[bench.act.marks.back() / 2] - edge;
  firmware.wait_commit();

  bool placed = false;
  for (int round = 1; round < 5 && !placed; round++) {
    candidate[4].i = fixed(0.01 * (round + 1));
    checks().expect(adapt.write_coef(HMP_VEC_NEW, candidate), "window", "c_new write got PSLVERR");
    firmware.set_gain_out(round % 2 == 0 ? 26000 : hmp::kUnityGain);

    // the marker follows the arming edge by more than a BUILD takes, so the BUILD starts after the commit
    edge = bench.next_strobe_pattern_edge(bench.cycle() + 4);
    marks = bench.act.marks.size();
    firmware.commit(true);
    if (!checks().expect(edge + commit_lead - build_lead > bench.cycle(), "scenario",
                         format("round %d: the BUILD would have to start before the commit", round))) {
      break;
    }
    bench.run_until_cycle(edge + commit_lead - build_lead);
    checks().expect(adapt.start_build(), "build", "BUILD got PSLVERR");
    end = adapt.wait_end(kBuildWatchdog);
    checks().expect(end.done && end.swaps == 1, "build", format("round %d: the BUILD did not swap", round));
    firmware.wait_commit();
    stamp = firmware.read(HMP_SWAP_TS);
    if (!checks().expect(bench.act.marks.size() > marks, "scenario", "no marker after the commit")) break;
    uint64_t mark = bench.act.marks.back();
    placed = stamp == mark;
    checks().note(format("round %d: marker on sample %llu, SWAP_TS %u", round, static_cast<unsigned long long>(mark),
                         stamp));
    build_lead += (static_cast<int64_t>(stamp) - static_cast<int64_t>(mark)) / 2;
  }
  checks().expect(placed, "scenario", "no BUILD swap started on the pair of a commit marker");
  adapt.finish();
}

// Phase cycles of an iteration, read from the run. The predistorter output carries a pair in every cycle, so a
// SAMPLE_COUNT read places every sample index at a cycle.
int64_t output_cycle(Context& context, uint32_t index) {
  context.firmware.read(HMP_SAMPLE_COUNT);
  const auto& [cycle, count] = context.firmware.sample_count_reads.back();
  return cycle + static_cast<int32_t>(index - count) / 2;
}

// first cycle of each phase from the capture on, from CAPTURE_TS, OBS_DELAY and the CYCLES registers of the
// phases that have ended; last is the final cycle counted in CYCLES_BUILD, once that is written
struct PhaseStarts {
  int64_t k0 = -1;
  int64_t align = -1;
  int64_t accum = -1;
  int64_t solve = -1;
  int64_t build = -1;
  int64_t last = -1;
};

PhaseStarts phase_starts(Context& context, bool build_counted) {
  Firmware& firmware = context.firmware;
  PhaseStarts starts;
  starts.k0 = output_cycle(context, firmware.read(HMP_CAPTURE_TS));
  int64_t delay = (firmware.read(HMP_OBS_DELAY) & 0xFFEu) / 2;
  starts.align = starts.k0 + delay + context.params.capture_len / 2 + 5;
  starts.accum = starts.align + firmware.read(HMP_CYCLES_ALIGN);
  starts.solve = starts.accum + firmware.read(HMP_CYCLES_ACCUM);
  starts.build = starts.solve + firmware.read(HMP_CYCLES_SOLVE);
  if (build_counted) starts.last = starts.build + firmware.read(HMP_CYCLES_BUILD) - 1;
  return starts;
}

uint32_t phase_of(const PhaseStarts& starts, int64_t cycle) {
  if (cycle > starts.last) return HMP_PHASE_IDLE;
  if (cycle >= starts.build) return HMP_PHASE_BUILD;
  if (cycle >= starts.solve) return HMP_PHASE_SOLVE;
  if (cycle >= starts.accum) return HMP_PHASE_ACCUM;
  if (cycle >= starts.align) return HMP_PHASE_ALIGN;
  return HMP_PHASE_CAPTURE;
}

// bench cycle before the setup cycle of an access whose first access cycle is `cycle`
bool place_access(Context& context, int64_t cycle, const std::string& what) {
  if (!checks().expect(context.bench.cycle() <= cycle - 2, "scenario",
                       format("%s: cycle %lld already passed when the access was placed for its first access cycle "
                              "%lld",
                              what.c_str(), static_cast<long long>(context.bench.cycle()),
                              static_cast<long long>(cycle)))) {
    return false;
  }
  context.bench.run_until_cycle(cycle - 2);
  return true;
}

// PHASE in one cycle, by a read whose first access cycle it is, or a value no read returns if it is too late
constexpr uint32_t kPhaseUnread = 8;

uint32_t phase_in(Context& context, int64_t cycle, const std::string& what) {
  if (!place_access(context, cycle, what)) return kPhaseUnread;
  return HMP_ADAPT_PHASE(context.bench.apb(false, HMP_ADAPT_STATUS, 0).rdata);
}

// BUILD and SWAP of an accepted iteration, counted from the first BUILD cycle
struct SwapWindow {
  bool found = false;
  int64_t first = 0;   // first SWAP cycle
  int64_t length = 0;  // CYCLES_BUILD
};

// The build takes the same cycles in every iteration. A polled iteration checks the phase starts against the
// reads and brackets the first SWAP cycle to three cycles, and single reads in further iterations pin it.
SwapWindow swap_window(Context& context, Adapt& adapt) {
  Bench& bench = context.bench;
  SwapWindow window;
  const std::string what = "timing iteration";
  Kept before = keep(context, adapt);
  if (!start_run(adapt, 1, kMuHalf, what)) return window;
  std::vector<std::pair<int64_t, uint32_t>> reads;
  int64_t start = bench.cycle();
  for (;;) {
    ApbResult result = bench.apb(false, HMP_ADAPT_STATUS, 0);
    uint32_t phase = HMP_ADAPT_PHASE(result.rdata);
    if (phase == HMP_PHASE_IDLE || result.complete_cycle - start > kRunWatchdog) break;
    reads.push_back({result.complete_cycle - 1, phase});
  }
  RunEnd end = adapt.wait_end(4000);
  if (!checks().expect(end.done && end.iterations == 1, "adapt_end",
                       format("%s: done %d, reject %d (%s)", what.c_str(), end.done, end.rejected,
                              reason_name(end.reason)))) {
    return window;
  }
  expect_accepted(context, adapt, before, what);

  PhaseStarts starts = phase_starts(context, true);
  window.length = starts.last - starts.build + 1;
  int64_t last_build = -1;
  int64_t first_swap = -1;
  int wrong = 0;
  std::string first_wrong;
  for (const auto& [cycle, phase] : reads) {
    if (cycle < starts.k0) continue;
    uint32_t expected = phase_of(starts, cycle);
    bool agrees = phase == expected || (expected == HMP_PHASE_BUILD && phase == HMP_PHASE_SWAP);
    if (!agrees && wrong++ == 0) {
      first_wrong = format("cycle %lld read %s, expected %s", static_cast<long long>(cycle), phase_name(phase),
                           phase_name(expected));
    }
    if (phase == HMP_PHASE_BUILD) last_build = cycle;
    if (phase == HMP_PHASE_SWAP && first_swap < 0) first_swap = cycle;
  }
  checks().note(format("%s: capture from cycle %lld, ALIGN from %lld, ACCUM from %lld, SOLVE from %lld, BUILD from "
                       "%lld to %lld with SWAP, read in %zu cycles",
                       what.c_str(), static_cast<long long>(starts.k0), static_cast<long long>(starts.align),
                       static_cast<long long>(starts.accum), static_cast<long long>(starts.solve),
                       static_cast<long long>(starts.build), static_cast<long long>(starts.last), reads.size()));
  bool ok = checks().expect(wrong == 0, "phase_cycles",
                            format("%s: %d PHASE reads disagree with CAPTURE_TS and the CYCLES registers, first %s",
                                   what.c_str(), wrong, first_wrong.c_str()));
  ok &= checks().expect(last_build >= starts.build && first_swap > last_build && first_swap <= starts.last,
                        "phase_cycles",
                        format("%s: BUILD last read in cycle %lld and SWAP first read in cycle %lld, BUILD and SWAP "
                               "counted from %lld to %lld",
                               what.c_str(), static_cast<long long>(last_build), static_cast<long long>(first_swap),
                               static_cast<long long>(starts.build), static_cast<long long>(starts.last)));
  if (!ok) return window;

  // one read a run between the two polled ones, and the last counted cycle, which must still read SWAP
  window.first = first_swap - starts.build;
  for (int64_t offset = last_build + 1 - starts.build; offset < first_swap - starts.build; offset++) {
    std::string probe = format("PHASE read %lld cycles into BUILD", static_cast<long long>(offset));
    before = keep(context, adapt);
    if (!start_run(adapt, 1, kMuHalf, probe) || !reach_phase(context, HMP_PHASE_BUILD, probe)) {
      adapt.wait_end(kRunWatchdog);
      return window;
    }
    PhaseStarts run = phase_starts(context, false);
    uint32_t phase = phase_in(context, run.build + offset, probe);
    uint32_t last = phase_in(context, run.build + window.length - 1, probe + ", last counted cycle");
    end = adapt.wait_end(kRunWatchdog);
    uint32_t counted = context.firmware.read(HMP_CYCLES_BUILD);
    ok = checks().expect(end.done && end.iterations == 1 && counted == window.length && last == HMP_PHASE_SWAP &&
                             (phase == HMP_PHASE_BUILD || phase == HMP_PHASE_SWAP),
                         "phase_cycles",
                         format("%s: done %d, %d iteration(s), CYCLES_BUILD %u against %lld, PHASE %s there and %s in "
                                "the last counted cycle",
                                probe.c_str(), end.done, end.iterations, counted,
                                static_cast<long long>(window.length), phase_name(phase), phase_name(last)));
    if (!ok) return window;
    expect_accepted(context, adapt, before, probe);
    if (phase == HMP_PHASE_SWAP) {
      window.first = offset;
      break;
    }
  }
  window.found = true;
  checks().note(format("BUILD and SWAP take %lld cycles, SWAP from cycle %lld of them", static_cast<long long>(window.length),
                       static_cast<long long>(window.first)));
  return window;
}

// LUT_SWAP with its first access cycle in the first and in the last cycle of SWAP, placed from the phase cycles
// of the run; the write is refused with no side effect and the granted swap is the only one
void lut_swap_in_swap(Context& context) {
  Adapt adapt(context);
  adapt.start(base_setup());
  Firmware& firmware = context.firmware;
  const uint32_t command = (firmware.dpd_enable ? HMP_DPD_ENABLE : 0u) | HMP_DPD_LUT_SWAP;
  checks().expect(firmware.lut_swap(), "lut_swap", "LUT_SWAP of the whole shadow bank while idle was refused");

  SwapWindow window = swap_window(context, adapt);
  if (!window.found) {
    adapt.finish();
    return;
  }
  for (int64_t offset : {window.first, window.length - 1}) {
    std::string what = format("LUT_SWAP in SWAP, first access cycle %lld cycles into BUILD", static_cast<long long>(offset));
    Kept before = keep(context, adapt);
    if (!start_run(adapt, 1, kMuHalf, what) || !reach_phase(context, HMP_PHASE_BUILD, what)) {
      adapt.wait_end(kRunWatchdog);
      continue;
    }
    PhaseStarts starts = phase_starts(context, false);
    uint32_t control = firmware.read(HMP_DPD_CTRL);
    uint32_t dpd = firmware.read(HMP_DPD_STATUS);
    if (!place_access(context, starts.build + offset, what)) {
      adapt.wait_end(kRunWatchdog);
      continue;
    }
    ApbResult result = firmware.access(true, HMP_DPD_CTRL, command);
    uint32_t kept = firmware.read(HMP_DPD_CTRL);
    checks().expect(result.slverr, "pslverr",
                    format("%s: write of 0x%08x set up in cycle %lld and completed in cycle %lld was accepted, "
                           "expected PSLVERR while the run is active",
                           what.c_str(), command, static_cast<long long>(result.setup_cycle),
                           static_cast<long long>(result.complete_cycle)));
    checks().expect(kept == control, "side_effect",
                    format("%s: DPD_CTRL 0x%08x after the write, 0x%08x before it", what.c_str(), kept, control));

    RunEnd end = adapt.wait_end(kRunWatchdog);
    uint32_t counted = firmware.read(HMP_CYCLES_BUILD);
    uint32_t dpd_after = firmware.read(HMP_DPD_STATUS);
    checks().expect(end.done && end.iterations == 1 && end.swaps == 1, "adapt_end",
                    format("%s: done %d, %d iteration(s) and %d swap(s), expected the one granted swap", what.c_str(),
                           end.done, end.iterations, end.swaps));
    checks().expect(counted == window.length, "phase_cycles",
                    format("%s: CYCLES_BUILD %u, %lld in the timing iteration, so the write was not placed in SWAP",
                           what.c_str(), counted, static_cast<long long>(window.length)));
    checks().expect((dpd_after & HMP_DPD_STATUS_ENABLED) == (dpd & HMP_DPD_STATUS_ENABLED) &&
                        HMP_DPD_STATUS_LAST_REJECT(dpd_after) == HMP_REJECT_NONE,
                    "side_effect",
                    format("%s: DPD_STATUS 0x%08x after the run, 0x%08x before the write", what.c_str(), dpd_after,
                           dpd));
    if (end.done) expect_accepted(context, adapt, before, what);
  }
  checks().expect(firmware.lut_swap(), "lut_swap", "LUT_SWAP after the runs was refused");
  adapt.finish();
}

// the guard muted by a trip or MUTE, then released with open limits and back at unity
void recover_guard(Context& context, uint32_t ramp_step, const std::string& what) {
  wait_muted(context, what);
  context.firmware.set_guard_limits(hmp::GuardLimits(), ramp_step);
  context.firmware.guard_action(GuardAction::kRelease);
  wait_unity(context, what);
}

// peak limit zero, so that the first pair of the window trips
void arm_peak_trip(Context& context, uint32_t ramp_step) {
  hmp::GuardLimits any_peak;
  any_peak.peak_limit = 0;
  any_peak.peak_count = 0;
  context.firmware.guard_action(GuardAction::kDisable);
  context.firmware.set_guard_limits(any_peak, ramp_step);
}

// Cycles from the completion of an ENABLE write with a peak limit of zero to the first cycle with
// GUARD_STATUS.TRIPPED set. The interrupt line, which may follow IRQ_STATUS a cycle late, bounds it from above,
// and single reads in repeated trips find the first cycle. The stream carries a pair in every cycle, so the
// distance is the same for every write. Returns -1 if no trip was seen.
int64_t trip_lead(Context& context, uint32_t ramp_step) {
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  const std::string what = "trip lead";
  uint32_t enabled = firmware.irq_enable;
  firmware.clear_irq(HMP_IRQ_GUARD_TRIP);
  firmware.write(HMP_IRQ_ENABLE, HMP_IRQ_GUARD_TRIP);
  firmware.irq_enable = HMP_IRQ_GUARD_TRIP;
  arm_peak_trip(context, ramp_step);
  firmware.guard_action(GuardAction::kEnable);
  int64_t written = firmware.guard_actions.back().complete_cycle;
  int64_t rise = -1;
  while (rise < 0 && bench.cycle() - written <= 1000) {
    bench.step();
    if (bench.irq_now()) rise = bench.cycle();
  }
  firmware.clear_irq(HMP_IRQ_GUARD_TRIP);
  firmware.write(HMP_IRQ_ENABLE, enabled);
  firmware.irq_enable = enabled;
  if (!checks().expect(rise >= 0, "guard_status", "no irq within 1000 cycles of ENABLE with a peak limit of zero")) {
    return -1;
  }
  recover_guard(context, ramp_step, what);

  int64_t lead = -1;
  for (int64_t distance = rise - written; distance > 0; distance--) {
    arm_peak_trip(context, ramp_step);
    firmware.guard_action(GuardAction::kEnable);
    bench.run_until_cycle(firmware.guard_actions.back().complete_cycle + distance - 2);
    bool tripped = (bench.apb(false, HMP_GUARD_STATUS, 0).rdata & HMP_GUARD_STATUS_TRIPPED) != 0;
    recover_guard(context, ramp_step, what);
    if (!tripped) break;
    lead = distance;
  }
  checks().expect(lead > 0, "guard_status",
                  format("GUARD_STATUS.TRIPPED not set %lld cycles after ENABLE, where irq was high",
                         static_cast<long long>(rise - written)));
  checks().note(format("ENABLE with a peak limit of zero completes %lld cycles before TRIPPED is set, and irq "
                       "rises %lld cycles after ENABLE",
                       static_cast<long long>(lead), static_cast<long long>(rise - written)));
  return lead;
}

// The grant is made in the last BUILD cycle. A trip or mute that sets TRIPPED in that cycle rejects the
// iteration, and one that sets it in the next cycle, the first of SWAP, leaves the swap and rejects the next
// iteration. Both are placed by a MUTE write, whose TRIPPED cycle the specification gives, and by a measured peak
// trip whose distance from its ENABLE write is measured before the runs.
void guard_grant_cycle(Context& context) {
  Adapt adapt(context);
  adapt.start(base_setup());
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  const uint32_t ramp_step = 0x400;
  enable_open_guard(context, ramp_step);

  SwapWindow window = swap_window(context, adapt);
  if (!window.found) {
    adapt.finish();
    return;
  }
  const int64_t grant = window.first - 1;
  const int64_t lead = trip_lead(context, ramp_step);

  struct Case {
    bool mute;
    int64_t tripped;
  };
  std::vector<Case> cases = {{true, grant}, {true, grant + 1}};
  if (lead > 0) {
    cases.push_back({false, grant});
    cases.push_back({false, grant + 1});
  }
  for (const Case& item : cases) {
    bool rejects = item.tripped <= grant;
    std::string what = format("%s setting TRIPPED %lld cycles into BUILD, grant in cycle %lld",
                              item.mute ? "MUTE" : "peak trip", static_cast<long long>(item.tripped),
                              static_cast<long long>(grant));
    Kept before = keep(context, adapt);
    if (!item.mute) arm_peak_trip(context, ramp_step);
    if (!start_run(adapt, rejects ? 1 : 2, kMuHalf, what) || !reach_phase(context, HMP_PHASE_BUILD, what)) {
      adapt.wait_end(kRunWatchdog);
      continue;
    }
    PhaseStarts starts = phase_starts(context, false);
    int64_t tripped = starts.build + item.tripped;

    // a register write completes in the cycle after its first access cycle
    int64_t written = item.mute ? tripped - 1 : tripped - lead;
    if (place_access(context, written - 1, what)) {
      firmware.guard_action(item.mute ? GuardAction::kMute : GuardAction::kEnable);
      checks().expect(firmware.guard_actions.back().complete_cycle == written, "scenario",
                      format("%s: GUARD_CTRL write completed in cycle %lld, placed for %lld", what.c_str(),
                             static_cast<long long>(firmware.guard_actions.back().complete_cycle),
                             static_cast<long long>(written)));
      if (!item.mute && place_access(context, tripped, what)) {
        uint32_t status = bench.apb(false, HMP_GUARD_STATUS, 0).rdata;
        checks().expect((status & HMP_GUARD_STATUS_TRIPPED) != 0, "guard_status",
                        format("%s: GUARD_STATUS 0x%08x in cycle %lld, TRIPPED not set", what.c_str(), status,
                               static_cast<long long>(tripped)));
      }
    }

    RunEnd end = adapt.wait_end(kRunWatchdog);
    if (rejects) {
      expect_reject(context, adapt, end, HMP_REJECT_GUARD, before, true, what + ", in the grant cycle");
      checks().expect(end.iterations == 0, "adapt_end",
                      format("%s: %d iteration(s) accepted", what.c_str(), end.iterations));
    } else {
      expect_reject_after_grant(context, adapt, end, HMP_REJECT_GUARD, before, what + ", after the grant");
    }
    uint32_t status = firmware.read(HMP_GUARD_STATUS);
    checks().expect((status & (item.mute ? HMP_GUARD_CAUSE_FIRMWARE : HMP_GUARD_CAUSE_PEAK)) != 0, "guard_status",
                    format("%s: GUARD_STATUS 0x%08x shows another cause", what.c_str(), status));
    recover_guard(context, ramp_step, what);
  }

  firmware.guard_action(GuardAction::kDisable);
  checks().expect(adapt.checked_iteration(kMuHalf, 2), "adapt_end", "iteration after the trips failed");
  adapt.finish();
}

// A measured peak trip ends a capture in its middle, at the first TRIPPED cycle, which the measured distance from
// its ENABLE write gives. The next iterations' captures must be replayed bit for bit with the DC estimate frozen
// up to that cycle. A fast DC estimate and a short settle time make a freeze window one cycle off show in the
// stored samples of the next capture.
void trip_capture_replay(Context& context) {
  Adapt adapt(context);
  AdaptSetup setup = base_setup();
  setup.dc_shift = 10;
  adapt.start(setup);
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  const uint32_t ramp_step = 0x400;
  const std::string what = "peak trip in the middle of a capture";
  firmware.write(HMP_SETTLE, 64);

  const int64_t lead = trip_lead(context, ramp_step);
  if (lead <= 0) {
    adapt.finish();
    return;
  }
  arm_peak_trip(context, ramp_step);
  Kept before = keep(context, adapt);
  if (!start_run(adapt, 1, kMuHalf, what) || !reach_phase(context, HMP_PHASE_CAPTURE, what)) {
    adapt.wait_end(kRunWatchdog);
    adapt.finish();
    return;
  }
  bench.run(context.params.capture_len / 4);
  firmware.guard_action(GuardAction::kEnable);
  int64_t tripped = firmware.guard_actions.back().complete_cycle + lead;
  RunEnd end = adapt.wait_end(kRunWatchdog);
  expect_reject(context, adapt, end, HMP_REJECT_GUARD, before, false, what);

  // the trip must fall inside the running capture
  int64_t k0 = output_cycle(context, firmware.read(HMP_CAPTURE_TS));
  int64_t last = k0 + (firmware.read(HMP_OBS_DELAY) & 0xFFEu) / 2 + context.params.capture_len / 2 - 1;
  if (checks().expect(tripped > k0 && tripped < last, "scenario",
                      format("%s: TRIPPED from cycle %lld, the capture runs from cycle %lld to %lld", what.c_str(),
                             static_cast<long long>(tripped), static_cast<long long>(k0),
                             static_cast<long long>(last)))) {
    adapt.record_trip(tripped);
  }
  checks().note(format("%s: capture from cycle %lld ended by TRIPPED in cycle %lld, %lld cycles before its nominal "
                       "end",
                       what.c_str(), static_cast<long long>(k0), static_cast<long long>(tripped),
                       static_cast<long long>(last - tripped)));

  recover_guard(context, ramp_step, what);
  checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "iteration after the trip failed");
  checks().expect(adapt.checked_iteration(kMuHalf, 2), "adapt_end", "second iteration after the trip failed");
  adapt.finish();
}

// DPD_CTRL writes that would change ENABLE, written through the phases of a run
void dpd_ctrl_in_run(Context& context) {
  Adapt adapt(context);
  adapt.start(base_setup());
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  const std::string what = "DPD_CTRL with ENABLE changed during a run";
  checks().expect(firmware.dpd_enable, "scenario", what + ": ENABLE was not set before the run");

  Kept before = keep(context, adapt);
  uint32_t dpd = firmware.read(HMP_DPD_STATUS);
  uint32_t control = 0;
  int refused_tried = 0;
  int in_build = 0;

  // refused writes, each with ENABLE cleared
  auto refuse_flipped = [&](uint32_t command, const char* name, const std::string& when, bool expect_phase) {
    uint32_t phase_before = HMP_ADAPT_PHASE(bench.apb(false, HMP_ADAPT_STATUS, 0).rdata);
    ApbResult result = firmware.access(true, HMP_DPD_CTRL, command);
    uint32_t phase_after = HMP_ADAPT_PHASE(bench.apb(false, HMP_ADAPT_STATUS, 0).rdata);
    refused_tried++;
    if (expect_phase && phase_before != HMP_PHASE_IDLE && phase_after != HMP_PHASE_IDLE) {
      checks().expect(result.slverr, "pslverr",
                      format("%s: %s (0x%08x) in %s, set up in cycle %lld, completed in cycle %lld, was accepted, "
                             "expected PSLVERR",
                             what.c_str(), name, command, when.c_str(), static_cast<long long>(result.setup_cycle),
                             static_cast<long long>(result.complete_cycle)));
    }
    uint32_t readback = firmware.read(HMP_DPD_CTRL);
    checks().expect(readback == control, "side_effect",
                    format("%s: DPD_CTRL 0x%08x after %s in %s, expected 0x%08x", what.c_str(), readback, name,
                           when.c_str(), control));
    uint32_t status = firmware.read(HMP_DPD_STATUS);
    checks().expect(((status & HMP_DPD_STATUS_ENABLED) != 0) == firmware.dpd_enable, "side_effect",
                    format("%s: DPD_STATUS 0x%08x after %s in %s, expected ENABLED %d kept", what.c_str(), status,
                           name, when.c_str(), firmware.dpd_enable));
  };
  struct Command {
    uint32_t value;
    const char* name;
  };
  const Command refused[] = {
      {HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(2) | HMP_DPD_MU(0x1234), "ADAPT with ENABLE cleared"},
      {HMP_DPD_BUILD, "BUILD with ENABLE cleared"},
      {HMP_DPD_LUT_SWAP, "LUT_SWAP with ENABLE cleared"},
      {HMP_DPD_ABORT | HMP_DPD_LUT_SWAP, "ABORT and LUT_SWAP with ENABLE cleared"},
      {HMP_DPD_ABORT | HMP_DPD_BUILD | HMP_DPD_ITER_COUNT(3), "ABORT and BUILD with ENABLE cleared"},
  };

  // accepted write, ENABLE only
  auto write_enable = [&](bool enable, const std::string& when) {
    uint32_t value = (enable ? HMP_DPD_ENABLE : 0u) | HMP_DPD_ITER_COUNT(9) | HMP_DPD_MU(0x0777);
    ApbResult result = firmware.access(true, HMP_DPD_CTRL, value);
    if (!checks().expect(!result.slverr, "pslverr",
                         format("%s: DPD_CTRL 0x%08x with ENABLE %d and no action in %s got PSLVERR", what.c_str(),
                                value, enable, when.c_str()))) {
      return;
    }
    ActChange change;
    change.kind = hmp::ActEvent::kEnable;
    change.enable = enable;
    change.setup_cycle = result.setup_cycle;
    change.complete_cycle = result.complete_cycle;
    firmware.act_changes.push_back(change);
    firmware.dpd_enable = enable;
    control = (control & ~HMP_DPD_ENABLE) | (enable ? HMP_DPD_ENABLE : 0u);
    uint32_t readback = firmware.read(HMP_DPD_CTRL);
    checks().expect(readback == control, "registers",
                    format("%s: DPD_CTRL 0x%08x after writing 0x%08x in %s, expected 0x%08x (ENABLE taken, "
                           "ITER_COUNT and MU kept)",
                           what.c_str(), readback, value, when.c_str(), control));
    uint32_t status = firmware.read(HMP_DPD_STATUS);
    checks().expect(((status & HMP_DPD_STATUS_ENABLED) != 0) == enable, "registers",
                    format("%s: DPD_STATUS 0x%08x after ENABLE %d in %s", what.c_str(), status, enable, when.c_str()));
  };

  auto during = [&]() {
    control = firmware.read(HMP_DPD_CTRL);
    checks().expect((control & HMP_DPD_ENABLE) != 0 && HMP_DPD_ITER_COUNT(1) == (control & HMP_DPD_ITER_COUNT(0xFF)),
                    "registers", format("%s: DPD_CTRL 0x%08x at the start of the run", what.c_str(), control));
    const uint32_t phases[] = {HMP_PHASE_WAIT, HMP_PHASE_CAPTURE, HMP_PHASE_ACCUM};
    for (uint32_t step : phases) {
      if (!reach_phase(context, step, what)) return;
      std::string when = phase_name(step);
      for (const auto& command : refused) refuse_flipped(command.value, command.name, when, true);
      if (step == HMP_PHASE_ACCUM) {
        write_enable(false, when);
        bench.run(500);
        for (const auto& command : refused) {
          refuse_flipped(command.value | HMP_DPD_ENABLE, command.name, when + " with ENABLE low", true);
        }
        write_enable(true, when);
      }
    }

    // back to back through BUILD
    if (!reach_phase(context, HMP_PHASE_BUILD, what)) return;
    for (;;) {
      ApbResult result = firmware.access(true, HMP_DPD_CTRL, refused[1].value);
      uint32_t phase = HMP_ADAPT_PHASE(bench.apb(false, HMP_ADAPT_STATUS, 0).rdata);
      refused_tried++;
      checks().expect(result.slverr, "pslverr",
                      format("%s: BUILD with ENABLE cleared, completed in cycle %lld after BUILD was read, was "
                             "accepted, expected PSLVERR",
                             what.c_str(), static_cast<long long>(result.complete_cycle)));
      if (phase != HMP_PHASE_BUILD) break;
      in_build++;
    }
    uint32_t readback = firmware.read(HMP_DPD_CTRL);
    checks().expect(readback == control, "side_effect",
                    format("%s: DPD_CTRL 0x%08x after the writes in BUILD, expected 0x%08x", what.c_str(), readback,
                           control));
  };
  bool passed = adapt.checked_iteration(kMuHalf, 1, during);

  checks().note(format("%d refused DPD_CTRL writes, %d of them with BUILD read after them", refused_tried, in_build));
  checks().expect(in_build > 0, "scenario", what + ": no write lay between two reads of BUILD");
  uint32_t dpd_after = firmware.read(HMP_DPD_STATUS);
  checks().expect((dpd_after & HMP_DPD_STATUS_ENABLED) == (dpd & HMP_DPD_STATUS_ENABLED) &&
                      HMP_DPD_STATUS_LAST_REJECT(dpd_after) == HMP_REJECT_NONE,
                  "side_effect",
                  format("%s: DPD_STATUS 0x%08x after the run, 0x%08x before it, expected ENABLED kept and "
                         "LAST_REJECT NONE",
                         what.c_str(), dpd_after, dpd));
  if (passed) expect_accepted(context, adapt, before, what);
  adapt.finish();
}

// Settle time of the capture-edge tests, so that a capture thrown away after its end is followed by a second one
// well inside the alignment time.
constexpr uint32_t kShortSettle = 20;

// the running capture, from CAPTURE_TS once it has moved on from the stamp of the capture before
struct CaptureWindow {
  uint32_t stamp = 0;
  int64_t k0 = -1;
  int64_t last = -1;   // last running cycle, k0 + D + W - 1
  int64_t align = -1;  // first alignment cycle
};

bool capture_window(Context& context, Adapt& adapt, uint32_t previous, CaptureWindow& window,
                    const std::string& what) {
  if (!reach_phase(context, HMP_PHASE_CAPTURE, what)) return false;
  Firmware& firmware = context.firmware;
  uint32_t stamp = previous;
  for (int read = 0; read < 16 && stamp == previous; read++) stamp = firmware.read(HMP_CAPTURE_TS);
  if (!checks().expect(stamp != previous, "capture_ts",
                       format("%s: CAPTURE_TS still %u after PHASE read CAPTURE", what.c_str(), stamp))) {
    return false;
  }
  adapt.record_capture_stamp();
  window.stamp = stamp;
  window.k0 = output_cycle(context, stamp);
  window.last = window.k0 + (firmware.read(HMP_OBS_DELAY) & 0xFFEu) / 2 + context.params.capture_len / 2 - 1;
  window.align = window.last + 6;
  return true;
}

// a register write placed to complete in `cycle`
bool write_in(Context& context, int64_t cycle, const std::function<void()>& write, const std::string& what) {
  if (!place_access(context, cycle - 1, what)) return false;
  write();
  return checks().expect(context.bench.cycle() == cycle, "scenario",
                         format("%s: the write completed in cycle %lld, placed for %lld", what.c_str(),
                                static_cast<long long>(context.bench.cycle()), static_cast<long long>(cycle)));
}

// ADAPT_REJECT within the abort bound of an ABORT write that completed in `written`
void expect_abort_irq(Context& context, int64_t written, const std::string& what) {
  Bench& bench = context.bench;
  int64_t seen = -1;
  while (bench.cycle() - written <= 4 * kAbortIrqCycles) {
    ApbResult result = bench.apb(false, HMP_IRQ_STATUS, 0);
    if (result.rdata & HMP_IRQ_ADAPT_REJECT) {
      seen = result.complete_cycle;
      break;
    }
  }
  checks().expect(seen >= 0 && seen - written <= kAbortIrqCycles + 2, "abort",
                  format("%s: ADAPT_REJECT %s %lld cycles after the ABORT write, the bound is %lld", what.c_str(),
                         seen >= 0 ? "seen" : "not seen",
                         static_cast<long long>((seen >= 0 ? seen : bench.cycle()) - written),
                         static_cast<long long>(kAbortIrqCycles)));
}

// A reject in whose cycle the specification does not say whether the build had started, so the stale mark
// is read and noted, and everything else is checked as for any reject.
void expect_reject_mark_open(Context& context, Adapt& adapt, const RunEnd& end, uint32_t reason, const Kept& before,
                             const std::string& what) {
  Kept seen = before;
  seen.stale = (context.firmware.read(HMP_STATUS) & HMP_STATUS_LUT_STALE) != 0;
  checks().note(format("%s: LUT_STALE %d after the reject", what.c_str(), seen.stale));
  expect_reject(context, adapt, end, reason, seen, false, what);
  if (seen.stale && !before.stale) shadow_stale(context);
}

// tdd_tx_on low in one cycle, from the last running cycle of a capture to the first alignment cycle. Only a
// running cycle discards the capture, so the last running cycle restarts it, and in every later cycle the
// iteration goes on with its first capture. Where a capture is longer than 1,024 samples, only the run low in
// the second cycle after the capture goes on to the swap, and the others are aborted about 200 cycles after the
// alignment start.
void tdd_after_capture(Context& context) {
  Adapt adapt(context);
  adapt.start(base_setup());
  Firmware& firmware = context.firmware;
  firmware.write(HMP_SETTLE, kShortSettle);
  const int64_t span = (firmware.read(HMP_OBS_DELAY) & 0xFFEu) / 2 + context.params.capture_len / 2;
  const bool every_whole = context.params.capture_len <= 1024;
  int number = 0;

  for (int64_t offset = span - 1; offset <= span + 5; offset++) {
    const bool discards = offset == span - 1;
    const bool whole = every_whole || offset == span + 1;
    std::string what = format("tdd_tx_on low in cycle k0 + D + W %+lld", static_cast<long long>(offset - span));
    uint32_t restarts = firmware.read(HMP_RESTART_COUNT);
    uint32_t previous = firmware.read(HMP_CAPTURE_TS);
    Kept before = keep(context, adapt);
    CaptureWindow window;
    int64_t low = -1;
    uint32_t at_align = kPhaseUnread;
    uint32_t later = kPhaseUnread;
    auto during = [&]() {
      if (!capture_window(context, adapt, previous, window, what)) return;
      low = window.k0 + offset;
      adapt.tdd_fall(low, 1);
      at_align = phase_in(context, window.align, what);
      if (!whole) later = phase_in(context, window.align + 200, what);
    };

    bool accepted = false;
    if (whole) {
      accepted = adapt.checked_iteration(kMuHalf, ++number, during);
    } else if (start_run(adapt, 1, kMuHalf, what)) {
      during();
      abort_and_check(context, adapt, before, false, what + ", aborted in ALIGN");
    }
    if (window.k0 < 0) continue;
    checks().note(format("%s: capture from cycle %lld (CAPTURE_TS %u), last running cycle %lld, tdd_tx_on low in "
                         "cycle %lld, PHASE %s in cycle %lld",
                         what.c_str(), static_cast<long long>(window.k0), window.stamp,
                         static_cast<long long>(window.last), static_cast<long long>(low), phase_name(at_align),
                         static_cast<long long>(window.align)));

    uint32_t stamp = firmware.read(HMP_CAPTURE_TS);
    uint32_t count = firmware.read(HMP_RESTART_COUNT);
    if (discards) {
      checks().expect(count == restarts + 1, "restart_count",
                      format("%s, a running cycle: RESTART_COUNT moved from %u to %u, expected one restart",
                             what.c_str(), restarts, count));
      checks().expect(at_align != HMP_PHASE_ALIGN, "adapt_phase",
                      format("%s, a running cycle: PHASE reads ALIGN in cycle %lld, so the capture was kept",
                             what.c_str(), static_cast<long long>(window.align)));
      uint64_t earliest = sample_at(context, low + kShortSettle);
      uint64_t latest = sample_at(context, low + kShortSettle + 64);
      checks().expect(stamp >= earliest && stamp <= latest, "capture_ts",
                      format("%s, a running cycle: CAPTURE_TS %u, expected a second capture after the settle time "
                             "(samples %llu to %llu)",
                             what.c_str(), stamp, static_cast<unsigned long long>(earliest),
                             static_cast<unsigned long long>(latest)));
    } else {
      checks().expect(count == restarts, "restart_count",
                      format("%s, after the capture: RESTART_COUNT moved from %u to %u, expected no restart",
                             what.c_str(), restarts, count));
      checks().expect(stamp == window.stamp, "capture_ts",
                      format("%s, after the capture: CAPTURE_TS %u, expected %u of the first capture", what.c_str(),
                             stamp, window.stamp));
      checks().expect(at_align == HMP_PHASE_ALIGN, "adapt_phase",
                      format("%s, after the capture: PHASE %s in cycle %lld, the alignment start, expected ALIGN",
                             what.c_str(), phase_name(at_align), static_cast<long long>(window.align)));
      if (!whole) {
        checks().expect(later == HMP_PHASE_ALIGN, "adapt_phase",
                        format("%s, after the capture: PHASE %s 200 cycles into the alignment, expected ALIGN",
                               what.c_str(), phase_name(later)));
      }
    }
    if (whole) checks().expect(accepted, "adapt_end", what + ": the iteration was not accepted on its checks");
  }
  adapt.finish();
}

// GUARD_CTRL.MUTE and DPD_CTRL.ABORT completing in each cycle from the last running cycle of a capture to the
// alignment start, and ABORT completing in the cycle of a discard in the middle and at the end of a capture. A
// mute rejects with GUARD and an abort with ABORTED, ahead of the end of the capture and of a restart, so no
// restart is counted and no second capture starts. A whole iteration follows.
void capture_end_requests(Context& context) {
  Adapt adapt(context);
  adapt.start(base_setup());
  Firmware& firmware = context.firmware;
  const uint32_t ramp_step = 0x400;
  firmware.write(HMP_SETTLE, kShortSettle);
  enable_open_guard(context, ramp_step);

  enum class Kind { kMute, kAbort, kAbortDiscard };
  struct Case {
    Kind kind;
    int64_t offset;  // of the completing cycle from the last running cycle
  };
  std::vector<Case> cases;
  for (int64_t offset = 0; offset <= 6; offset++) cases.push_back({Kind::kMute, offset});
  for (int64_t offset = 0; offset <= 6; offset++) cases.push_back({Kind::kAbort, offset});
  cases.push_back({Kind::kAbortDiscard, -context.params.capture_len / 4});
  cases.push_back({Kind::kAbortDiscard, 0});

  for (const Case& item : cases) {
    const bool mute = item.kind == Kind::kMute;
    std::string what = format("%s completing in cycle k0 + D + W - 1 %+lld%s", mute ? "MUTE" : "ABORT",
                              static_cast<long long>(item.offset),
                              item.kind == Kind::kAbortDiscard ? " with tdd_tx_on low in it" : "");
    uint32_t restarts = firmware.read(HMP_RESTART_COUNT);
    uint32_t previous = firmware.read(HMP_CAPTURE_TS);
    Kept before = keep(context, adapt);
    firmware.clear_irq(HMP_IRQ_ADAPT_REJECT | HMP_IRQ_ADAPT_DONE);
    if (!start_run(adapt, 1, kMuHalf, what)) continue;
    CaptureWindow window;
    bool placed = capture_window(context, adapt, previous, window, what);
    int64_t written = window.last + item.offset;
    if (placed && item.kind == Kind::kAbortDiscard) adapt.tdd_fall(written, 1);
    if (placed) {
      placed = write_in(
          context, written,
          [&]() {
            if (mute) {
              firmware.guard_action(GuardAction::kMute);
            } else {
              checks().expect(adapt.abort(), "abort", what + ": ABORT got PSLVERR");
            }
          },
          what);
    }
    if (!placed) {
      adapt.abort();
      adapt.wait_end(kRunWatchdog);
      if (mute) release_guard(context, what);
      continue;
    }
    checks().note(format("%s: capture from cycle %lld, last running cycle %lld, write completed in cycle %lld",
                         what.c_str(), static_cast<long long>(window.k0), static_cast<long long>(window.last),
                         static_cast<long long>(written)));
    if (!mute) expect_abort_irq(context, written, what);
    RunEnd end = adapt.wait_end(kRunWatchdog);
    expect_reject(context, adapt, end, mute ? HMP_REJECT_GUARD : HMP_REJECT_ABORTED, before, false, what);
    uint32_t stamp = firmware.read(HMP_CAPTURE_TS);
    uint32_t count = firmware.read(HMP_RESTART_COUNT);
    checks().expect(count == restarts, "restart_count",
                    format("%s: RESTART_COUNT moved from %u to %u, expected no restart", what.c_str(), restarts,
                           count));
    checks().expect(stamp == window.stamp, "capture_ts",
                    format("%s: CAPTURE_TS %u, expected %u of the capture the %s ended", what.c_str(), stamp,
                           window.stamp, mute ? "mute" : "abort"));
    if (mute) release_guard(context, what);
  }

  firmware.guard_action(GuardAction::kDisable);
  checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "iteration after the capture-end cases failed");
  adapt.finish();
}

// ABORT and MUTE at the answer of a solve that passes. The first BUILD cycle is placed from CAPTURE_TS and the
// phase counts of the run itself, with CYCLES_SOLVE of a first iteration, because every passing solve of a build
// takes the same cycles. An ABORT completing three, two or one cycle before the first BUILD cycle rejects with
// ABORTED, and a MUTE that sets TRIPPED in one of those cycles with GUARD. Each group is followed by a whole
// iteration.
void solve_answer_requests(Context& context) {
  Adapt adapt(context);
  adapt.start(base_setup());
  Firmware& firmware = context.firmware;
  const uint32_t ramp_step = 0x400;
  firmware.write(HMP_SETTLE, kShortSettle);
  enable_open_guard(context, ramp_step);
  if (!checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "timing iteration failed")) {
    adapt.finish();
    return;
  }
  const int64_t solve = firmware.read(HMP_CYCLES_SOLVE);
  checks().note(format("CYCLES_SOLVE %lld of the timing iteration", static_cast<long long>(solve)));

  int number = 1;
  for (bool mute : {false, true}) {
    for (int64_t lead : {3, 2, 1}) {
      std::string what = format("%s %lld cycle(s) before the first BUILD cycle", mute ? "TRIPPED by MUTE" : "ABORT",
                                static_cast<long long>(lead));
      Kept before = keep(context, adapt);
      firmware.clear_irq(HMP_IRQ_ADAPT_REJECT | HMP_IRQ_ADAPT_DONE);
      if (!start_run(adapt, 1, kMuHalf, what)) continue;
      bool placed = reach_phase(context, HMP_PHASE_SOLVE, what);
      int64_t build = -1;
      int64_t written = -1;
      if (placed) {
        PhaseStarts starts = phase_starts(context, false);
        build = starts.solve + solve;
        written = build - lead - (mute ? 1 : 0);
        placed = write_in(
            context, written,
            [&]() {
              if (mute) {
                firmware.guard_action(GuardAction::kMute);
              } else {
                checks().expect(adapt.abort(), "abort", what + ": ABORT got PSLVERR");
              }
            },
            what);
      }
      if (!placed) {
        adapt.abort();
        adapt.wait_end(kRunWatchdog);
        if (mute) release_guard(context, what);
        continue;
      }
      checks().note(format("%s: first BUILD cycle %lld, write completed in cycle %lld", what.c_str(),
                           static_cast<long long>(build), static_cast<long long>(written)));
      if (!mute) expect_abort_irq(context, written, what);
      RunEnd end = adapt.wait_end(kRunWatchdog);
      if (!mute && lead == 1) {
        expect_reject_mark_open(context, adapt, end, HMP_REJECT_ABORTED, before, what);
      } else {
        expect_reject(context, adapt, end, mute ? HMP_REJECT_GUARD : HMP_REJECT_ABORTED, before, false, what);
      }
      if (mute) release_guard(context, what);
    }
    checks().expect(adapt.checked_iteration(kMuHalf, ++number), "adapt_end",
                    format("iteration after the %s cases failed", mute ? "MUTE" : "ABORT"));
  }
  firmware.guard_action(GuardAction::kDisable);
  adapt.finish();
}

// ABORT at the end of a solve that rejects with PIVOT, on a tone capture as in constant_envelope. The end of the
// solve comes from CYCLES_SOLVE of a first PIVOT run. Every ADAPT write completes in the same phase of the tone's
// period, so each capture holds the same part of the tone and its alignment and solve repeat. An ABORT whose
// write completes three or two cycles before the end is seen while PHASE still reads SOLVE and rejects with
// ABORTED. The specification does not place the answer of a rejecting solve against PHASE, so an ABORT that
// completes in the last SOLVE cycle or the one after may meet the answer or follow it, and there ABORTED and
// PIVOT are both taken. A whole iteration on noise follows.
void pivot_answer_abort(Context& context) {
  Adapt adapt(context);
  adapt.start(tone_setup());
  Firmware& firmware = context.firmware;
  Bench& bench = context.bench;
  firmware.write(HMP_SOLVE_CTRL, kSolveDefault);

  // DC removal off, as in constant_envelope
  firmware.write(HMP_OBS_CTRL, HMP_OBS_DC_SHIFT(12));
  const int period = 128;
  context.bench.carrier[0].set_source(tone(8000.0, period, 65536));
  adapt.run(20000);

  // one carrier sample in every two of five cycles
  const int64_t cycles_per_period = period * 5 / 2;
  Kept before = keep(context, adapt);
  if (!start_run(adapt, 1, kMuHalf, "PIVOT timing run")) return;
  const int64_t started = bench.cycle();
  RunEnd end = adapt.wait_end(kRunWatchdog);
  expect_reject(context, adapt, end, HMP_REJECT_PIVOT, before, false, "PIVOT timing run");
  const int64_t solve = firmware.read(HMP_CYCLES_SOLVE);
  checks().note(format("CYCLES_SOLVE %lld of the PIVOT timing run", static_cast<long long>(solve)));

  for (int64_t lead : {3, 2, 1, 0}) {
    std::string what = format("ABORT %lld cycle(s) before the end of a PIVOT solve", static_cast<long long>(lead));
    before = keep(context, adapt);
    CoefVector candidate = adapt.read_coef(HMP_VEC_NEW);
    CoefVector solution = adapt.read_coef(HMP_VEC_LS);
    firmware.clear_irq(HMP_IRQ_ADAPT_REJECT | HMP_IRQ_ADAPT_DONE);

    // the write completes three cycles after the last cycle run here
    int64_t phase = (bench.cycle() + 3 - started) % cycles_per_period;
    bench.run(phase == 0 ? 0 : cycles_per_period - phase);
    if (!start_run(adapt, 1, kMuHalf, what)) continue;
    checks().expect((bench.cycle() - started) % cycles_per_period == 0, "scenario",
                    format("%s: ADAPT completed in cycle %lld, not in the tone phase of the timing run",
                           what.c_str(), static_cast<long long>(bench.cycle())));
    bool placed = reach_phase(context, HMP_PHASE_SOLVE, what);
    int64_t written = -1;
    if (placed) {
      PhaseStarts starts = phase_starts(context, false);
      written = starts.solve + solve - lead;
      placed = write_in(
          context, written, [&]() { checks().expect(adapt.abort(), "abort", what + ": ABORT got PSLVERR"); }, what);
    }
    if (!placed) {
      adapt.abort();
      adapt.wait_end(kRunWatchdog);
      continue;
    }
    expect_abort_irq(context, written, what);
    end = adapt.wait_end(kRunWatchdog);
    if (lead > 1) {
      expect_reject(context, adapt, end, HMP_REJECT_ABORTED, before, false, what);
      continue;
    }
    checks().note(format("%s: LAST_REJECT %s", what.c_str(), reason_name(end.reason)));
    bool either = end.reason == HMP_REJECT_ABORTED || end.reason == HMP_REJECT_PIVOT;
    checks().expect(either, "reject_reason",
                    format("%s: LAST_REJECT %u (%s), expected ABORTED or PIVOT", what.c_str(), end.reason,
                           reason_name(end.reason)));
    expect_reject(context, adapt, end, either ? end.reason : HMP_REJECT_ABORTED, before, false, what);
    if (end.reason == HMP_REJECT_PIVOT) {
      expect_vector(adapt.read_coef(HMP_VEC_NEW), candidate, "c_new", what + ", c_new after the PIVOT reject");
      expect_vector(adapt.read_coef(HMP_VEC_LS), solution, "c_ls", what + ", c_ls after the PIVOT reject");
    }
  }

  // noise traffic
  firmware.write(HMP_OBS_CTRL, 0x110);
  context.bench.carrier[0].set_source(noise_carrier(65536, -13.0, context.options.seed * 101 + 7));
  adapt.run(20000);
  checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "iteration on noise after the aborts failed");
  adapt.finish();
}

// Resets with rst_n sampled low in exactly one cycle: the first reset (from random initial state with
// --random-init), one about 150 cycles after a reset, once the vectors have their reset values, and one after
// an identity BUILD that ended with SWAP_DONE. Each must give the reset state, and a run whose own reset is one
// cycle long must be accepted.
void one_cycle_reset(Context& context) {
  Bench& bench = context.bench;
  const Options& options = context.options;
  bench.reset(1);
  expect_reset_registers(context, "after a first reset of one cycle");

  bench.run_until_cycle(150);
  bench.reset(1);
  Firmware second(bench);
  Context after_vectors{options, context.params, bench, second, context.scoreboard, context.random};
  expect_reset_state(after_vectors, "after a one-cycle reset 150 cycles after a reset");

  identity_build(after_vectors, "identity BUILD before a one-cycle reset");
  uint32_t counted = second.read(HMP_CYCLES_BUILD);
  checks().note(format("CYCLES_BUILD %u after the identity BUILD", counted));
  bench.reset(1);
  Firmware third(bench);
  Context after_build{options, context.params, bench, third, context.scoreboard, context.random};
  expect_reset_state(after_build, "after a one-cycle reset that follows a BUILD");

  // a run on a model that starts at its own one-cycle reset
  Firmware firmware(bench);
  Scoreboard scoreboard(bench, firmware, options.text());
  Context again{options, context.params, bench, firmware, scoreboard, context.random};
  Adapt adapt(again);
  AdaptSetup setup = base_setup();
  setup.identity = AdaptSetup::Identity::kBuild;
  setup.reset_cycles = 1;
  adapt.start(setup);
  checks().expect(adapt.checked_iteration(kMuHalf, 1), "adapt_end", "iteration after a one-cycle reset failed");
  adapt.finish();
}

ScenarioRegistration registrations[] = {
    {"adapt_reset", adapt_reset},
    {"adapt_refusals", adapt_refusals},
    {"lut_swap_in_build", lut_swap_in_build},
    {"saturated_capture", saturated_capture},
    {"silent_capture", silent_capture},
    {"tdd_restart", tdd_restart},
    {"restart_limit", restart_limit},
    {"short_bursts", short_bursts},
    {"abort_wait", abort_wait},
    {"abort_capture", abort_capture},
    {"abort_align", abort_align},
    {"abort_accum", abort_accum},
    {"abort_solve", abort_solve},
    {"abort_build", abort_build},
    {"abort_after_grant", abort_after_grant},
    {"guard_grant", guard_grant},
    {"guard_trip_grant", guard_trip_grant},
    {"mute_capture", mute_capture},
    {"lut_overflow", lut_overflow},
    {"gain_bound", gain_bound},
    {"build_reject_then_adapt", build_reject_then_adapt},
    {"constant_envelope", constant_envelope},
    {"full_range_envelope", full_range_envelope},
    {"capture_edges", capture_edges},
    {"align_range", align_range},
    {"phase_cycles", phase_cycles},
    {"coef_range", coef_range},
    {"wideband_capture", wideband_capture},
    {"build_at_commit", build_at_commit},
    {"lut_swap_in_swap", lut_swap_in_swap},
    {"guard_grant_cycle", guard_grant_cycle},
    {"trip_capture_replay", trip_capture_replay},
    {"dpd_ctrl_in_run", dpd_ctrl_in_run},
    {"tdd_after_capture", tdd_after_capture},
    {"capture_end_requests", capture_end_requests},
    {"solve_answer_requests", solve_answer_requests},
    {"pivot_answer_abort", pivot_answer_abort},
    {"one_cycle_reset", one_cycle_reset},
};

}  // namespace
}  // namespace sim
