#ifndef HMP_MODEL_H
#define HMP_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace hmp {

struct Iq {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const Iq& other) const { return i == other.i && q == other.q; }
  bool operator!=(const Iq& other) const { return !(*this == other); }
};

struct Params {
  int num_carriers = 2;
  int mem_depth = 4;
  int lut_entries = 32;
  int num_cpg = 4;
  int capture_len = 4096;
};

constexpr int kPulseTaps = 255;
constexpr int kPulseCenter = 127;
constexpr int kUnityGain = 16384;

// LUT entry format: signed 14-bit I and Q with 12 fractional bits
constexpr int kLutWidth = 14;
constexpr int kLutFrac = 12;
constexpr int kLutFractionMinBits = 4;
constexpr int kLutFractionStepGap = 6;
constexpr int kLutUnity = 1 << kLutFrac;
constexpr int32_t kLutMin = -(1 << (kLutWidth - 1));
constexpr int32_t kLutMax = (1 << (kLutWidth - 1)) - 1;

// component of a LUT window word or build-port entry: bits [13:0], the bits above are ignored
int32_t lut_component(uint32_t field);

using PulseTable = std::array<Iq, kPulseTaps>;

// one branch-major LUT bank, entry [branch][index]
using LutBank = std::vector<std::vector<Iq>>;

// rounding and saturation of the specification
int64_t round_shift(int64_t value, int shift);
int32_t saturate(int64_t value);
bool saturates(int64_t value);

// nco sine and cosine of the 12-bit angle ph[31:20], from one octant table word
struct NcoValue {
  int32_t sine = 0;
  int32_t cosine = 0;
};
NcoValue nco_lookup(uint32_t angle);
int32_t nco_sine(uint32_t angle);
int32_t nco_cosine(uint32_t angle);

// channel filter: lowest bit of a signed-digit term kept exact, lower terms truncated to it
constexpr int kChanExactBit = 10;

// canonical signed digits of a coefficient, lowest first, each -1, 0 or +1
std::vector<int> signed_digits(int64_t value);

// channel filter sum F of one component over a history, newest sample at index 0
int64_t channel_sum(const std::vector<Iq>& history, int32_t Iq::*component);

// carrier input of one accept slot
struct SlotInput {
  std::array<Iq, 2> sample;
  std::array<bool, 2> present{};  // enabled and tvalid high in the slot
};

struct CarrierConfig {
  std::array<bool, 2> enable{};
  std::array<uint32_t, 2> freq{};
  std::array<int32_t, 2> gain{kUnityGain, kUnityGain};
};

struct CfrConfig {
  bool enable = false;
  uint32_t thresh = 0xFFFF;
};

// committed values, in force from composite sample `composite_index` (even)
// and fast sample 5 * composite_index
struct Commit {
  uint64_t composite_index = 0;
  CarrierConfig carrier;
  std::array<CfrConfig, 2> cfr;
  std::array<bool, 2> table_flip{};  // whole table written, flips at the mark
  std::array<PulseTable, 2> table;   // the new table where table_flip is set
  int32_t gain_out = kUnityGain;
};

// carrier path and composite sum at 30.72 Msample/s
class CarrierModel {
 public:
  explicit CarrierModel(const Params& params);
  void commit(const CarrierConfig& config);  // applies from the next step on
  Iq step(const SlotInput& input);           // composite sample of one slot

 private:
  Params params_;
  CarrierConfig config_;
  std::array<std::vector<Iq>, 2> history_;
  std::array<uint32_t, 2> phase_{};
};

// 5x interpolator
class InterpModel {
 public:
  InterpModel();
  std::array<Iq, 5> step(const Iq& composite);

 private:
  std::vector<Iq> history_;
};

// one CFR stage over a whole stream
struct CfrEvent {
  uint64_t sample_index = 0;  // first sample with the new values
  CfrConfig config;
  bool table_flip = false;
  PulseTable table{};
};

struct CfrResult {
  std::vector<Iq> out;
  uint64_t clips = 0;
  std::vector<uint64_t> peaks;      // sample index of every allocated peak
  std::vector<uint64_t> clipped;    // sample index of every hard-clipped peak
  std::vector<int> generator;       // generator of each allocated peak
};

// word widths of the pulse arithmetic: the generators use the top tap_bits of every 16-bit table tap and
// the pulse amplitude rounded to amplitude_bits; other values than the specified ones are for width sweeps
constexpr int kCfrTapBits = 11;
constexpr int kCfrAmplitudeBits = 9;

struct CfrWidths {
  int tap_bits = kCfrTapBits;
  int amplitude_bits = kCfrAmplitudeBits;
};

// p after the last input sample counts as zero, so the last 128 outputs can still change
CfrResult run_cfr_stage(const Params& params, const std::vector<Iq>& in, const std::vector<CfrEvent>& events,
                        const CfrWidths& widths = CfrWidths{});

// exact scale computation of a CFR peak: q = T / |x| in 16 fractional bits
uint32_t cfr_scale(uint32_t power, uint32_t thresh);

// clip value round(x q, 16) of a peak for the scale q
Iq cfr_clip(const Iq& x, uint32_t scale);

// pulse amplitude of a peak as the generators use it, sat(round(x - clip, 16 - amplitude_bits))
Iq cfr_amplitude(const Iq& x, const Iq& clip, int amplitude_bits = kCfrAmplitudeBits);

// predistorter over a whole stream
struct ActEvent {
  uint64_t sample_index = 0;  // first sample affected, always even
  enum Kind { kSwap, kEnable, kGainOut } kind = kSwap;
  LutBank bank;  // kSwap: new active bank
  bool enable = false;
  int32_t gain_out = kUnityGain;
};

struct ActResult {
  std::vector<Iq> v;
  std::vector<Iq> z;
  uint64_t saturated = 0;  // samples with any saturation
};

uint32_t magnitude(const Iq& x);
// grid step exponent s and interpolation fraction F = max(4, s - 6) of a build
int lut_step_bits(const Params& params);
int lut_fraction_bits(const Params& params);
Iq lut_interpolate(const Params& params, const std::vector<Iq>& lut, uint32_t r);
ActResult run_actuator(const Params& params, const std::vector<Iq>& in, const LutBank& initial_bank,
                       bool initial_enable, int32_t initial_gain_out, const std::vector<ActEvent>& events);

// guard gain, given the pair at which each gain change starts: the first pair whose gain moves by one
// step, so a trip in pair j is an event at j + 1; mute drops at the first pair of a ramp up
struct GuardEvent {
  uint64_t pair_index = 0;
  enum Kind { kRampDown, kRampUp } kind = kRampDown;
};

struct GuardResult {
  std::vector<Iq> dac;
  std::vector<int32_t> gain;  // per pair
  std::vector<bool> mute;     // per pair, pa_mute while that pair is on dac_data
};

GuardResult run_guard(const std::vector<Iq>& z, uint32_t ramp_step, const std::vector<GuardEvent>& events);

// first pair at which each trip rule fires for a stream, windows from pair `start`
struct GuardLimits {
  int window_log2 = 10;
  uint32_t power_limit = 0x7FFFFFFF;
  uint32_t peak_limit = 0x7FFFFFFF;
  uint32_t peak_count = 0;
};
int64_t guard_first_trip(const std::vector<Iq>& z, uint64_t start_pair, const GuardLimits& limits);

// every pair in which a trip rule fires, windows from pair `start`; cause bit 0 is power, bit 1 peak
struct GuardCondition {
  uint64_t pair = 0;
  uint32_t cause = 0;
};
std::vector<GuardCondition> guard_conditions(const std::vector<Iq>& z, uint64_t start_pair, const GuardLimits& limits);

// HIST_TS of a histogram started by a write that completes in `start_cycle`, from the cycles in which
// the source pairs reach the histogram since reset: the first pair counted is the first one after it
uint64_t histogram_stamp(const std::vector<int64_t>& source_cycles, int64_t start_cycle);

// power histogram of samples [first, first + count)
std::array<uint32_t, 32> histogram(const std::vector<Iq>& stream, uint64_t first, uint64_t count, int shift);

// whole transmit chain from slot inputs to the predistorter output
struct ChainResult {
  std::vector<Iq> composite;
  std::vector<Iq> interp;
  std::vector<Iq> cfr1;
  std::vector<Iq> cfr2;
  std::vector<Iq> v;
  std::vector<Iq> z;
  uint64_t clips[2] = {0, 0};
  uint64_t saturated = 0;
};

ChainResult run_chain(const Params& params, const std::vector<SlotInput>& slots, const std::vector<Commit>& commits,
                      const LutBank& initial_bank, const std::vector<ActEvent>& act_events);

LutBank identity_bank(const Params& params);

}  // namespace hmp

#endif
