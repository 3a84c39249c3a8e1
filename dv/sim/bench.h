#ifndef HMP_SIM_BENCH_H
#define HMP_SIM_BENCH_H

#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "hmp_model.h"

class VerilatedContext;
class Vhmp_top;

namespace sim {

struct Options;

// samples of one stream as seen at a tap, indexed from the first beat after reset
struct TapStream {
  int lanes = 2;
  std::vector<hmp::Iq> samples;
  std::vector<int64_t> beat_cycle;
  std::vector<uint64_t> marks;

  void clear();
  uint64_t beats() const { return beat_cycle.size(); }
  uint64_t beats_before(int64_t cycle) const;
};

class CarrierDriver {
 public:
  void set_source(const std::vector<hmp::Iq>& samples);
  void set_gaps(double probability, int max_length);
  void restart(uint64_t seed);

  // tvalid held low while suspended, the waiting sample kept
  void suspend(bool suspended) { suspended_ = suspended; }

  // valid and data for the next cycle, and the outcome of the cycle
  void drive(bool& valid, uint32_t& data);
  void complete(bool transferred);

  uint64_t transfers() const { return transfers_; }

 private:
  std::vector<hmp::Iq> source_;
  size_t position_ = 0;
  double gap_probability_ = 0.0;
  int gap_max_ = 0;
  int gap_left_ = 0;
  bool valid_ = false;
  bool suspended_ = false;
  uint64_t transfers_ = 0;
  std::mt19937_64 random_;
};

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
  bool timeout = false;
  int waits = 0;
  int64_t setup_cycle = 0;
  int64_t complete_cycle = 0;
};

// committed values carried by an armed commit
struct PendingCommit {
  int64_t armed_cycle = 0;
  hmp::Commit commit;
  bool resolved = false;
};

class Bench {
 public:
  Bench(const Options& options, const hmp::Params& params);
  ~Bench();

  const hmp::Params& params() const { return params_; }
  int64_t cycle() const { return cycle_; }

  // rst_n low for the given cycles, then high until cycle 0, the first cycle out of reset
  void reset(int cycles);
  void step();
  void run(int64_t cycles);
  void run_until_cycle(int64_t cycle);

  ApbResult apb(bool write, uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  void apb_setup_only(uint32_t address);

  // frame strobe
  void set_strobe_enable(bool enable) { strobe_enable_ = enable; }
  int64_t next_strobe_pattern_edge(int64_t from) const;
  const std::vector<int64_t>& strobe_edges() const { return strobe_edges_; }

  // commits and the carrier enables they schedule
  void arm_commit(int64_t armed_cycle, const hmp::Commit& commit);
  const std::vector<PendingCommit>& commits() const { return commits_; }
  uint32_t enable_at(uint64_t composite_index) const;

  CarrierDriver carrier[2];
  void set_carrier_offer_in_reset(bool offer) { offer_in_reset_ = offer; }

  // what was delivered and seen
  std::vector<hmp::SlotInput> slots;
  std::vector<int64_t> slot_cycle;
  uint64_t expected_underflow[2] = {0, 0};
  TapStream composite;
  TapStream interp;
  TapStream cfr1;
  TapStream cfr2;
  TapStream act;
  TapStream dac;
  std::vector<bool> dac_mute;            // pa_mute with each DAC pair
  std::vector<int64_t> mute_rise_cycle;  // cycles in which pa_mute rose after reset
  std::vector<int64_t> mute_fall_cycle;
  bool irq_now() const { return irq_; }
  bool pa_mute_now() const { return pa_mute_; }

  // called from the tap each cycle
  void tap_cycle(bool reset_n, bool composite_valid, bool composite_mark, uint32_t composite_data,
                 const bool valid[4], const bool mark[4], const uint64_t data[4]);
  void lut_tap(bool write, int branch, int entry, uint32_t data, bool mark_stale, bool build_pass, bool swap_req,
               bool swap_ack);

  // observation port, tdd_tx_on and the LUT build port, handled by the adaptation layer when set
  std::function<void(int64_t cycle, bool& tdd, bool& valid, uint64_t& data)> drive_observation;
  std::function<void(int64_t cycle, uint64_t data)> on_dac_pair;
  std::function<void(int64_t cycle, bool write, int branch, int entry, uint32_t data, bool mark_stale,
                     bool build_pass, bool swap_req, bool swap_ack)>
      on_lut_port;

  // called after the outputs of every cycle out of reset are seen
  std::function<void(int64_t cycle)> on_cycle;

  // latency in cycles from a carrier slot to the DAC pair holding its samples, -1 if unknown
  int64_t latency() const;

 private:
  void observe();
  void clear_records();
  void resolve_commits(int64_t strobe_edge);
  static bool in_slot(int64_t cycle) { return cycle >= 0 && (cycle % 5 == 0 || cycle % 5 == 2); }

  // the units see rst_n through a two-stage synchronizer and one tree register
  static constexpr int kResetDelay = 3;

  hmp::Params params_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhmp_top> top_;
  std::FILE* port_trace_ = nullptr;
  void trace_ports();
  int64_t cycle_ = -1;
  bool reset_n_ = false;
  uint32_t reset_history_ = 0;  // rst_n driven in earlier cycles, bit 0 the last one
  int powerup_cycles_ = 0;
  bool reset_known_ = false;
  bool unit_reset_n_ = false;   // reset of the units in the current cycle
  bool previous_edge_reset_ = false;
  bool previous_mute_ = true;
  bool offer_in_reset_ = true;

  // apb
  bool psel_ = false;
  bool penable_ = false;
  bool pwrite_ = false;
  uint32_t paddr_ = 0;
  uint32_t pwdata_ = 0;
  uint32_t pstrb_ = 0;
  bool pready_ = false;
  bool pslverr_ = false;
  uint32_t prdata_ = 0;
  bool irq_ = false;
  bool pa_mute_ = true;

  // carriers in the current cycle
  bool tvalid_[2] = {false, false};
  uint32_t tdata_[2] = {0, 0};
  bool tready_[2] = {false, false};

  // frame strobe
  int strobe_period_ = 2000;
  int strobe_width_ = 3;
  int strobe_phase_ = 1;
  bool strobe_enable_ = true;
  bool strobe_previous_ = false;
  bool strobe_now_ = false;
  std::vector<int64_t> strobe_edges_;

  std::vector<PendingCommit> commits_;
  std::vector<std::pair<uint64_t, uint32_t>> enable_schedule_;
  bool dac_started_ = false;
};

Bench* current_bench();

}  // namespace sim

#endif
