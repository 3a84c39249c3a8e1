#include "bench.h"

#include <algorithm>
#include <cstdlib>

#include "Vhmp_top.h"
#include "check.h"
#include "options.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace sim {

static Bench* active_bench = nullptr;

Bench* current_bench() { return active_bench; }

static hmp::Iq unpack(uint32_t word) {
  hmp::Iq sample;
  sample.i = static_cast<int16_t>(word & 0xFFFFu);
  sample.q = static_cast<int16_t>(word >> 16);
  return sample;
}

void TapStream::clear() {
  samples.clear();
  beat_cycle.clear();
  marks.clear();
}

uint64_t TapStream::beats_before(int64_t cycle) const {
  return static_cast<uint64_t>(std::lower_bound(beat_cycle.begin(), beat_cycle.end(), cycle) - beat_cycle.begin());
}

void CarrierDriver::set_source(const std::vector<hmp::Iq>& samples) {
  source_ = samples;
  position_ = 0;
}

void CarrierDriver::set_gaps(double probability, int max_length) {
  gap_probability_ = probability;
  gap_max_ = max_length;
}

void CarrierDriver::restart(uint64_t seed) {
  random_.seed(seed);
  position_ = 0;
  gap_left_ = 0;
  valid_ = false;
  transfers_ = 0;
}

void CarrierDriver::drive(bool& valid, uint32_t& data) {
  if (suspended_) {
    valid = false;
    data = 0;
    return;
  }
  if (!valid_ && gap_left_ == 0) valid_ = !source_.empty();
  if (gap_left_ > 0) gap_left_--;
  valid = valid_;
  if (source_.empty()) {
    data = 0;
  } else {
    const hmp::Iq& sample = source_[position_ % source_.size()];
    data = static_cast<uint32_t>(static_cast<uint16_t>(sample.i)) |
           (static_cast<uint32_t>(static_cast<uint16_t>(sample.q)) << 16);
  }
}

// a gap starts only after a transfer, so tvalid never drops while a sample waits
void CarrierDriver::complete(bool transferred) {
  if (!transferred) return;
  transfers_++;
  position_++;
  if (gap_probability_ > 0.0 && gap_max_ > 0) {
    std::uniform_real_distribution<double> chance(0.0, 1.0);
    if (chance(random_) < gap_probability_) {
      std::uniform_int_distribution<int> length(1, gap_max_);
      gap_left_ = length(random_);
      valid_ = false;
    }
  }
}

Bench::Bench(const Options& options, const hmp::Params& params) : params_(params) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<std::string> arguments = {"hmp_sim"};
  if (options.random_init) {
    arguments.push_back("+verilator+rand+reset+2");
    arguments.push_back(format("+verilator+seed+%llu", static_cast<unsigned long long>(options.seed % 2147483647 + 1)));
  }
  std::vector<const char*> pointers;
  for (const auto& argument : arguments) pointers.push_back(argument.c_str());
  context_->commandArgs(static_cast<int>(pointers.size()), pointers.data());
  context_->errorLimit(1 << 30);
  context_->fatalOnError(false);
  context_->assertOn(true);
  top_ = std::make_unique<Vhmp_top>(context_.get());
  active_bench = this;

  strobe_period_ = options.frame_period;
  std::mt19937_64 random(options.seed * 7919 + 17);
  strobe_phase_ = 1 + static_cast<int>(random() % static_cast<uint64_t>(strobe_period_ - 1));
  for (int index = 0; index < 2; index++) carrier[index].restart(options.seed * 31 + index);

  if (!options.port_trace.empty()) {
    port_trace_ = std::fopen(options.port_trace.c_str(), "w");
    if (port_trace_ == nullptr) checks().miss("setup", "cannot write the port trace " + options.port_trace);
  }

  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Bench::~Bench() {
  if (port_trace_ != nullptr) std::fclose(port_trace_);
  top_->final();
#if VM_COVERAGE
  if (const char* coverage_file = std::getenv("HMP_COVERAGE_FILE")) context_->coveragep()->write(coverage_file);
#endif
  active_bench = nullptr;
}

void Bench::clear_records() {
  slots.clear();
  slot_cycle.clear();
  expected_underflow[0] = expected_underflow[1] = 0;
  composite.lanes = 1;
  composite.clear();
  interp.clear();
  cfr1.clear();
  cfr2.clear();
  act.clear();
  dac.clear();
  dac_mute.clear();
  mute_rise_cycle.clear();
  mute_fall_cycle.clear();
  commits_.clear();
  enable_schedule_.clear();
  strobe_edges_.clear();
  dac_started_ = false;
}

void Bench::reset(int cycles) {
  reset_n_ = false;
  for (int index = 0; index < cycles; index++) step();
  reset_n_ = true;
  for (int index = 0; index < kResetDelay; index++) step();
}

void Bench::run(int64_t cycles) {
  for (int64_t index = 0; index < cycles; index++) step();
}

void Bench::run_until_cycle(int64_t cycle) {
  while (cycle_ < cycle) step();
}

int64_t Bench::next_strobe_pattern_edge(int64_t from) const {
  int64_t offset = ((from - strobe_phase_) % strobe_period_ + strobe_period_) % strobe_period_;
  return offset == 0 ? from : from + (strobe_period_ - offset);
}

uint32_t Bench::enable_at(uint64_t composite_index) const {
  uint32_t mask = 0;
  for (const auto& [index, value] : enable_schedule_) {
    if (index <= composite_index) mask = value;
  }
  if (params_.num_carriers < 2) mask &= 1u;
  return mask;
}

void Bench::arm_commit(int64_t armed_cycle, const hmp::Commit& commit) {
  PendingCommit pending;
  pending.armed_cycle = armed_cycle;
  pending.commit = commit;
  commits_.push_back(pending);
}

void Bench::resolve_commits(int64_t strobe_edge) {
  for (auto& pending : commits_) {
    if (pending.resolved || strobe_edge < pending.armed_cycle + 1) continue;
    int64_t slot = strobe_edge + 2;
    while (slot % 5 != 0) slot++;
    pending.commit.composite_index = static_cast<uint64_t>(2 * (slot / 5));
    pending.resolved = true;
    uint32_t mask = (pending.commit.carrier.enable[0] ? 1u : 0u) | (pending.commit.carrier.enable[1] ? 2u : 0u);
    enable_schedule_.push_back({pending.commit.composite_index, mask});
  }
}

void Bench::apb_setup_only(uint32_t address) {
  psel_ = true;
  penable_ = false;
  pwrite_ = false;
  paddr_ = address;
  step();
  psel_ = false;
}

ApbResult Bench::apb(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult result;
  psel_ = true;
  penable_ = false;
  pwrite_ = write;
  paddr_ = address;
  pwdata_ = write ? data : 0;
  pstrb_ = write ? strobe : 0;
  result.setup_cycle = cycle_ + 1;
  step();
  penable_ = true;
  for (;;) {
    step();
    if (pready_) break;
    result.waits++;
    if (result.waits > 2000) {
      result.timeout = true;
      checks().miss("apb", format("access to 0x%04x never completed (pready low for 2000 cycles)", address));
      break;
    }
  }
  result.complete_cycle = cycle_;
  result.rdata = prdata_;
  result.slverr = pslverr_;
  psel_ = false;
  penable_ = false;
  pwrite_ = false;
  paddr_ = 0;
  pwdata_ = 0;
  pstrb_ = 0;
  return result;
}

// one cycle: drive the inputs, look at the outputs, then the rising edge that ends the cycle
void Bench::step() {
  // Until the first rst_n value has passed the synchronizer and the tree, the reset of the
  // units is unknown, so the cycle counts as reset and the assertions are off.
  reset_known_ = powerup_cycles_ >= kResetDelay;
  unit_reset_n_ = reset_known_ && ((reset_history_ >> (kResetDelay - 1)) & 1u) != 0;
  context_->assertOn(reset_known_);
  if (!reset_known_) powerup_cycles_++;
  reset_history_ = (reset_history_ << 1) | (reset_n_ ? 1u : 0u);

  int64_t this_cycle = previous_edge_reset_ ? (unit_reset_n_ ? 0 : -1) : cycle_ + 1;
  if (!unit_reset_n_) this_cycle = -1;
  cycle_ = this_cycle;
  if (cycle_ == 0) clear_records();

  // frame strobe
  bool strobe = false;
  if (cycle_ >= 0 && strobe_enable_) {
    int64_t offset = ((cycle_ - strobe_phase_) % strobe_period_ + strobe_period_) % strobe_period_;
    strobe = offset < strobe_width_;
  }
  if (strobe && !strobe_previous_ && cycle_ >= 0) {
    strobe_edges_.push_back(cycle_);
    resolve_commits(cycle_);
  }
  strobe_previous_ = strobe;
  strobe_now_ = strobe;

  // carriers
  for (int index = 0; index < 2; index++) {
    carrier[index].drive(tvalid_[index], tdata_[index]);
    if (!(reset_n_ && unit_reset_n_) && !offer_in_reset_) tvalid_[index] = false;
  }

  top_->rst_n = reset_n_;
  top_->psel = psel_;
  top_->penable = penable_;
  top_->pwrite = pwrite_;
  top_->paddr = paddr_;
  top_->pwdata = pwdata_;
  top_->pstrb = pstrb_;
  top_->pprot = 0;
  top_->s0_axis_tvalid = tvalid_[0];
  top_->s0_axis_tdata = tdata_[0];
  top_->s1_axis_tvalid = tvalid_[1];
  top_->s1_axis_tdata = tdata_[1];
  bool tdd = false;
  bool obs_valid = false;
  uint64_t obs_data = 0;
  if (drive_observation && unit_reset_n_) drive_observation(cycle_, tdd, obs_valid, obs_data);
  top_->obs_data = obs_data;
  top_->obs_valid = obs_valid;
  top_->frame_strobe = strobe;
  top_->tdd_tx_on = tdd;
  top_->clk = 0;
  top_->eval();

  observe();
  if (port_trace_ != nullptr) trace_ports();
  if (on_cycle && cycle_ >= 0) on_cycle(cycle_);

  int errors_before = context_->errorCount();
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->errorCount() != errors_before) {
    checks().miss("assertion", format("cycle %lld: %d assertion failure(s), message above",
                                      static_cast<long long>(cycle_), context_->errorCount() - errors_before));
  }
  previous_edge_reset_ = !unit_reset_n_;
}

// One line a cycle: the inputs as driven before the rising edge, then the outputs seen before it.
void Bench::trace_ports() {
  std::fprintf(port_trace_, "%x %x %x %x %04x %08x %x %x %08x %x %08x %x %014llx %x %x  %08x %x %x %x %x %x %x %016llx %x\n",
               top_->rst_n, top_->psel, top_->penable, top_->pwrite, top_->paddr, top_->pwdata, top_->pstrb,
               top_->s0_axis_tvalid, top_->s0_axis_tdata, top_->s1_axis_tvalid, top_->s1_axis_tdata, top_->obs_valid,
               static_cast<unsigned long long>(top_->obs_data), top_->frame_strobe, top_->tdd_tx_on, top_->prdata,
               top_->pready, top_->pslverr, top_->irq, top_->s0_axis_tready, top_->s1_axis_tready, top_->dac_valid,
               static_cast<unsigned long long>(top_->dac_data), top_->pa_mute);
}

void Bench::observe() {
  pready_ = top_->pready;
  pslverr_ = top_->pslverr;
  prdata_ = top_->prdata;
  irq_ = top_->irq;
  pa_mute_ = top_->pa_mute;
  tready_[0] = top_->s0_axis_tready;
  tready_[1] = top_->s1_axis_tready;
  bool dac_valid = top_->dac_valid;
  uint64_t dac_data = top_->dac_data;

  // reset values, held in every cycle of the units' reset and in cycle 0
  if (reset_known_ && (previous_edge_reset_ || !unit_reset_n_)) {
    bool quiet = !pready_ && !pslverr_ && !irq_ && !tready_[0] && !tready_[1] && !dac_valid && prdata_ == 0 &&
                 dac_data == 0;
    checks().expect(quiet, "reset", format("cycle %lld (%s): pready=%d pslverr=%d irq=%d tready=%d%d dac_valid=%d prdata=0x%08x dac_data=0x%016llx, all expected zero",
                                           static_cast<long long>(cycle_), unit_reset_n_ ? "cycle 0" : "in reset", pready_, pslverr_,
                                           irq_, tready_[0], tready_[1], dac_valid, prdata_,
                                           static_cast<unsigned long long>(dac_data)));
    if (unit_reset_n_) {
      checks().expect(!pa_mute_, "reset", format("cycle 0: pa_mute high, expected low"));
    } else {
      checks().expect(pa_mute_, "reset", format("cycle %lld in reset: pa_mute low, expected high",
                                                static_cast<long long>(cycle_)));
    }
  }

  // prdata is zero outside the completing cycle of a read
  bool read_completing = psel_ && penable_ && pready_ && !pwrite_;
  if (reset_known_ && !read_completing && prdata_ != 0) {
    checks().miss("apb", format("cycle %lld: prdata 0x%08x outside a completing read", static_cast<long long>(cycle_),
                                prdata_));
  }

  if (!unit_reset_n_) {
    for (int index = 0; index < 2; index++) carrier[index].complete(false);
    previous_mute_ = pa_mute_;
    return;
  }

  // carrier slots
  bool slot = in_slot(cycle_);
  uint64_t composite_index = slots.size();
  uint32_t mask = slot ? enable_at(composite_index) : 0;
  hmp::SlotInput input;
  for (int index = 0; index < 2; index++) {
    bool enabled = (mask >> index) & 1u;
    bool expected_ready = slot && enabled;
    if (tready_[index] != expected_ready) {
      checks().miss("tready", format("cycle %lld carrier %d: tready %d, expected %d (%s, carrier %s)",
                                     static_cast<long long>(cycle_), index, tready_[index], expected_ready,
                                     slot ? format("slot of composite sample %llu", static_cast<unsigned long long>(composite_index)).c_str() : "no slot",
                                     enabled ? "enabled" : "disabled"));
    } else {
      checks().pass("tready");
    }
    bool transferred = tvalid_[index] && tready_[index];
    carrier[index].complete(transferred);
    if (slot && enabled) {
      if (tvalid_[index]) {
        input.present[index] = true;
        input.sample[index] = unpack(tdata_[index]);
      } else {
        expected_underflow[index]++;
      }
    }
  }
  if (slot) {
    slots.push_back(input);
    slot_cycle.push_back(cycle_);
  }

  // dac port
  if (dac_started_ && !dac_valid) {
    checks().miss("dac", format("cycle %lld: dac_valid dropped after the first valid pair", static_cast<long long>(cycle_)));
  }
  if (dac_valid) {
    dac_started_ = true;
    dac.samples.push_back(unpack(static_cast<uint32_t>(dac_data)));
    dac.samples.push_back(unpack(static_cast<uint32_t>(dac_data >> 32)));
    dac.beat_cycle.push_back(cycle_);
    dac_mute.push_back(pa_mute_);
    if (on_dac_pair) on_dac_pair(cycle_, dac_data);
  }
  if (pa_mute_ && !previous_mute_) mute_rise_cycle.push_back(cycle_);
  if (!pa_mute_ && previous_mute_ && cycle_ > 0) mute_fall_cycle.push_back(cycle_);
  previous_mute_ = pa_mute_;
}

void Bench::tap_cycle(bool reset_n, bool composite_valid, bool composite_mark, uint32_t composite_data,
                      const bool valid[4], const bool mark[4], const uint64_t data[4]) {
  if (!reset_n || cycle_ < 0) return;
  if (composite_valid) {
    if (composite_mark) composite.marks.push_back(composite.samples.size());
    composite.samples.push_back(unpack(composite_data));
    composite.beat_cycle.push_back(cycle_);
  }
  TapStream* streams[4] = {&interp, &cfr1, &cfr2, &act};
  for (int index = 0; index < 4; index++) {
    if (!valid[index]) continue;
    TapStream& stream = *streams[index];
    if (mark[index]) stream.marks.push_back(stream.samples.size());
    stream.samples.push_back(unpack(static_cast<uint32_t>(data[index])));
    stream.samples.push_back(unpack(static_cast<uint32_t>(data[index] >> 32)));
    stream.beat_cycle.push_back(cycle_);
  }
}

void Bench::lut_tap(bool write, int branch, int entry, uint32_t data, bool mark_stale, bool build_pass, bool swap_req,
                    bool swap_ack) {
  if (cycle_ < 0 || !on_lut_port) return;
  on_lut_port(cycle_, write, branch, entry, data, mark_stale, build_pass, swap_req, swap_ack);
}

// even composite samples start in a slot and end up in the lane 0 of a pair
int64_t Bench::latency() const {
  if (dac.beat_cycle.empty() || slot_cycle.empty()) return -1;
  uint64_t pair = 0;
  return dac.beat_cycle[pair] - slot_cycle[0];
}

}  // namespace sim
