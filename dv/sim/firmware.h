#ifndef HMP_SIM_FIRMWARE_H
#define HMP_SIM_FIRMWARE_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "hmp_model.h"

namespace sim {

// a predistorter change whose exact pair the harness cannot know from APB timing
struct ActChange {
  hmp::ActEvent::Kind kind = hmp::ActEvent::kSwap;
  hmp::LutBank bank;
  bool enable = false;
  int64_t setup_cycle = 0;
  int64_t complete_cycle = 0;
  bool swap_ts_read = false;
  uint32_t swap_ts = 0;
  bool sequencer = false;  // granted by the adaptation sequencer: setup is the swap request, complete its acknowledge
};

struct HistRequest {
  bool dac_source = false;
  int shift = 0;
  uint32_t pairs = 0;
  int64_t setup_cycle = 0;
  int64_t complete_cycle = 0;
  bool done = false;
  uint32_t ts = 0;
  std::array<uint32_t, 32> bins{};
};

struct GuardAction {
  enum Kind { kEnable, kRelease, kMute, kDisable } kind = kEnable;
  hmp::GuardLimits limits;
  uint32_t ramp_step = 0x100;
  int64_t setup_cycle = 0;
  int64_t complete_cycle = 0;
};

// firmware routines built on the register header, with the shadow state they imply
class Firmware {
 public:
  explicit Firmware(Bench& bench);

  // raw and checked accesses
  ApbResult access(bool write, uint32_t address, uint32_t data = 0, uint32_t strobe = 0xF);
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data);
  bool write_refused(uint32_t address, uint32_t data, const std::string& reason, uint32_t strobe = 0xF);
  bool read_refused(uint32_t address, const std::string& reason);

  // identity and build parameters
  bool check_identity(const std::string& requested_params);

  // committed values
  void set_carrier(int carrier, uint32_t freq, int32_t gain);
  void set_carrier_enable(uint32_t mask);
  void set_cfr(uint32_t ctrl, uint32_t thresh1, uint32_t thresh2);
  void set_gain_out(int32_t gain);
  void load_pulse(int stage, const hmp::PulseTable& table, int words = hmp::kPulseTaps);
  void commit(bool on_strobe_edge = false);
  bool wait_commit(int64_t timeout_cycles = 20000);

  // predistorter
  void load_lut(const hmp::LutBank& bank);
  bool lut_swap();
  void set_dpd_enable(bool enable);

  // histogram
  void program_histogram(bool dac_source, int shift, uint32_t pairs);
  void start_histogram(bool dac_source, int shift, uint32_t pairs, bool programmed = false);
  bool wait_histogram(int64_t timeout_cycles);

  // guard
  void set_guard_limits(const hmp::GuardLimits& limits, uint32_t ramp_step);
  void guard_action(GuardAction::Kind kind);

  // read back every register that a refused write could have touched
  std::map<uint32_t, uint32_t> snapshot(bool with_tables, bool traffic = false);
  void compare_snapshot(const std::map<uint32_t, uint32_t>& before, const std::string& context);

  void clear_irq(uint32_t bits);
  uint32_t irq_seen() const { return irq_seen_; }

  // state implied by what was written
  hmp::CarrierConfig carrier;
  std::array<hmp::CfrConfig, 2> cfr;
  int32_t gain_out = hmp::kUnityGain;
  std::array<hmp::PulseTable, 2> pulse_shadow{};
  std::array<std::array<bool, hmp::kPulseTaps>, 2> pulse_written{};
  std::array<bool, 2> pulse_shadow_known{};
  std::array<bool, 2> table_valid{};
  std::array<bool, 2> table_err{};
  hmp::LutBank lut_shadow;
  std::vector<std::vector<bool>> lut_written;
  bool lut_stale = true;
  bool lut_active_valid = false;
  bool dpd_enable = false;
  uint32_t irq_enable = 0;
  bool commit_armed = false;

  std::vector<ActChange> act_changes;
  std::vector<HistRequest> histograms;
  std::vector<GuardAction> guard_actions;
  hmp::GuardLimits guard_limits;
  uint32_t guard_ramp_step = 0x100;
  bool guard_enabled = false;
  std::vector<std::pair<int64_t, uint32_t>> sample_count_reads;
  std::vector<std::pair<int64_t, uint32_t>> obs_ctrl_writes;  // completing cycle and value, since the last reset

 private:
  void check_waits(uint32_t address, bool write, uint32_t data, const ApbResult& result);

  Bench& bench_;
  uint32_t irq_seen_ = 0;
};

}  // namespace sim

#endif
