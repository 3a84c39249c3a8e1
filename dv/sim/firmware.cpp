#include "firmware.h"

#include "check.h"
#include "hmp_regs.h"
#include "options.h"

namespace sim {

Firmware::Firmware(Bench& bench) : bench_(bench) {
  const hmp::Params& params = bench.params();
  int branches = 2 * params.mem_depth;
  lut_shadow.assign(branches, std::vector<hmp::Iq>(params.lut_entries));
  lut_written.assign(branches, std::vector<bool>(params.lut_entries, false));
}

static bool in_lut_window(uint32_t address) { return address >= 0x1000u && address < 0x2000u; }
static bool in_pulse_window(uint32_t address) { return address >= 0x2000u && address < 0x2800u; }

void Firmware::check_waits(uint32_t address, bool write, uint32_t data, const ApbResult& result) {
  // windows complete within their stated access cycles, registers after exactly one wait state
  int limit = 1;
  bool exact = address < 0x200u;
  if (in_lut_window(address)) {
    limit = 4;
    exact = false;
  } else if (in_pulse_window(address)) {
    limit = 131;
    exact = false;
  } else if (address >= 0x3000u && address < 0xF000u) {
    limit = 9;
    exact = false;
  } else if (address == HMP_DPD_CTRL && write && (data & HMP_DPD_LUT_SWAP)) {
    limit = 2000;
    exact = false;
  }
  checks().expect(exact ? result.waits == limit : result.waits <= limit, "apb",
                  format("%s 0x%04x took %d wait states, %s %d", write ? "write" : "read", address, result.waits,
                         exact ? "a register access has" : "the limit is", limit));
}

ApbResult Firmware::access(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult result = bench_.apb(write, address, data, strobe);
  if (!result.timeout) check_waits(address, write, data, result);
  if (write && address == HMP_OBS_CTRL && !result.slverr && !result.timeout) {
    obs_ctrl_writes.push_back({result.complete_cycle, data});
  }
  return result;
}

uint32_t Firmware::read(uint32_t address) {
  ApbResult result = access(false, address);
  checks().expect(!result.slverr, "apb", format("read of 0x%04x got PSLVERR", address));
  if (address == HMP_IRQ_STATUS) irq_seen_ |= result.rdata;
  if (address == HMP_SAMPLE_COUNT) sample_count_reads.push_back({result.complete_cycle, result.rdata});
  return result.rdata;
}

void Firmware::write(uint32_t address, uint32_t data) {
  ApbResult result = access(true, address, data);
  checks().expect(!result.slverr, "apb", format("write of 0x%08x to 0x%04x got PSLVERR", data, address));
}

bool Firmware::write_refused(uint32_t address, uint32_t data, const std::string& reason, uint32_t strobe) {
  ApbResult result = access(true, address, data, strobe);
  return checks().expect(result.slverr, "pslverr",
                         format("write of 0x%08x (pstrb 0x%x) to 0x%04x was accepted, expected PSLVERR: %s", data,
                                strobe, address, reason.c_str()));
}

bool Firmware::read_refused(uint32_t address, const std::string& reason) {
  ApbResult result = access(false, address);
  bool ok = checks().expect(result.slverr, "pslverr",
                            format("read of 0x%04x was accepted, expected PSLVERR: %s", address, reason.c_str()));
  checks().expect(result.rdata == 0, "apb", format("refused read of 0x%04x returned 0x%08x", address, result.rdata));
  return ok;
}

bool Firmware::check_identity(const std::string& requested_params) {
  const hmp::Params& params = bench_.params();
  uint32_t id = read(HMP_ID);
  bool ok = checks().expect(id == 0x484D5031u, "registers", format("ID reads 0x%08x, expected 0x484d5031", id));
  uint32_t value = read(HMP_PARAMS);
  int capture_log2 = 0;
  while ((1 << capture_log2) < params.capture_len) capture_log2++;
  uint32_t expected = static_cast<uint32_t>(params.num_carriers) | (static_cast<uint32_t>(params.mem_depth) << 4) |
                      (static_cast<uint32_t>(params.lut_entries) << 8) |
                      (static_cast<uint32_t>(params.num_cpg) << 16) | (static_cast<uint32_t>(capture_log2) << 24);
  ok &= checks().expect(value == expected, "params",
                        format("PARAMS reads 0x%08x, the build has 0x%08x (%s)", value, expected,
                               build_config_name().c_str()));
  if (!requested_params.empty()) {
    hmp::Params requested;
    requested.num_carriers = HMP_PARAMS_NUM_CARRIERS(value);
    requested.mem_depth = HMP_PARAMS_MEM_DEPTH(value);
    requested.lut_entries = HMP_PARAMS_LUT_ENTRIES(value);
    requested.num_cpg = HMP_PARAMS_NUM_CPG(value);
    requested.capture_len = 1 << HMP_PARAMS_CAPTURE_LOG2(value);
    hmp::Params from_register = requested;
    std::string error = parse_params(requested_params, requested);
    ok &= checks().expect(error.empty(), "params", "--params: " + error);
    bool match = requested.num_carriers == from_register.num_carriers &&
                 requested.mem_depth == from_register.mem_depth &&
                 requested.lut_entries == from_register.lut_entries && requested.num_cpg == from_register.num_cpg &&
                 requested.capture_len == from_register.capture_len;
    ok &= checks().expect(match, "params",
                          format("--params %s does not match PARAMS 0x%08x of this build", requested_params.c_str(),
                                 value));
  }
  return ok;
}

void Firmware::set_carrier(int index, uint32_t freq, int32_t gain) {
  write(index == 0 ? HMP_CAR0_FREQ : HMP_CAR1_FREQ, freq);
  write(index == 0 ? HMP_CAR0_GAIN : HMP_CAR1_GAIN, static_cast<uint32_t>(gain) & 0xFFFFu);
  carrier.freq[index] = freq;
  carrier.gain[index] = static_cast<int16_t>(gain);
}

void Firmware::set_carrier_enable(uint32_t mask) {
  write(HMP_CAR_ENABLE, mask);
  carrier.enable[0] = mask & 1u;
  carrier.enable[1] = (mask & 2u) && bench_.params().num_carriers > 1;
}

void Firmware::set_cfr(uint32_t ctrl, uint32_t thresh1, uint32_t thresh2) {
  write(HMP_CFR_CTRL, ctrl);
  write(HMP_CFR1_THRESH, thresh1);
  write(HMP_CFR2_THRESH, thresh2);
  cfr[0].enable = ctrl & 1u;
  cfr[1].enable = ctrl & 2u;
  cfr[0].thresh = thresh1 & 0xFFFFu;
  cfr[1].thresh = thresh2 & 0xFFFFu;
}

void Firmware::set_gain_out(int32_t gain) {
  write(HMP_DPD_GOUT, static_cast<uint32_t>(gain) & 0xFFFFu);
  gain_out = static_cast<int16_t>(gain);
}

void Firmware::load_pulse(int stage, const hmp::PulseTable& table, int words) {
  for (int tap = 0; tap < words && tap < hmp::kPulseTaps; tap++) {
    write(HMP_PULSE_TAP(stage, tap), HMP_IQ(table[tap].i, table[tap].q));
    pulse_shadow[stage][tap] = table[tap];
    pulse_written[stage][tap] = true;
  }
}

void Firmware::commit(bool on_strobe_edge) {
  hmp::Commit next;
  next.carrier = carrier;
  next.cfr = cfr;
  next.gain_out = gain_out;
  for (int stage = 0; stage < 2; stage++) {
    bool all = true;
    for (bool written : pulse_written[stage]) all &= written;
    next.table_flip[stage] = all;
    next.table[stage] = pulse_shadow[stage];
  }
  if (on_strobe_edge) {
    int64_t edge = bench_.next_strobe_pattern_edge(bench_.cycle() + 4);
    bench_.run_until_cycle(edge - 3);
  }
  ApbResult result = access(true, HMP_CTRL, HMP_CTRL_COMMIT);
  checks().expect(!result.slverr, "commit", "CTRL.COMMIT got PSLVERR");
  if (on_strobe_edge) {
    bool edge = false;
    for (int64_t cycle : bench_.strobe_edges()) edge |= cycle == result.complete_cycle;
    checks().expect(edge, "commit",
                    format("CTRL.COMMIT completed in cycle %lld, not in the cycle of a strobe edge as intended",
                           static_cast<long long>(result.complete_cycle)));
  }
  if (!result.slverr) {
    bench_.arm_commit(result.complete_cycle, next);
    commit_armed = true;
  }
  uint32_t status = read(HMP_STATUS);
  checks().expect((status & (HMP_STATUS_COMMIT_ARMED | HMP_STATUS_COMMIT_IN_FLIGHT)) != 0, "commit",
                  format("STATUS 0x%08x right after CTRL.COMMIT shows neither armed nor in flight", status));
}

bool Firmware::wait_commit(int64_t timeout_cycles) {
  int64_t start = bench_.cycle();
  uint32_t status = 0;
  do {
    status = read(HMP_STATUS);
    if (bench_.cycle() - start > timeout_cycles) {
      checks().miss("commit", format("commit still armed or in flight after %lld cycles (STATUS 0x%08x)",
                                     static_cast<long long>(timeout_cycles), status));
      return false;
    }
  } while (status & (HMP_STATUS_COMMIT_ARMED | HMP_STATUS_COMMIT_IN_FLIGHT));
  commit_armed = false;

  const PendingCommit& pending = bench_.commits().back();
  if (!checks().expect(pending.resolved, "commit", "commit finished before the harness saw a strobe edge after it")) {
    return false;
  }
  uint64_t marked = 5 * pending.commit.composite_index;
  checks().note(format("commit: armed in cycle %lld, marked composite sample %llu (fast sample %llu)",
                       static_cast<long long>(pending.armed_cycle),
                       static_cast<unsigned long long>(pending.commit.composite_index),
                       static_cast<unsigned long long>(marked)));
  uint32_t stamp = read(HMP_COMMIT_TS);
  checks().expect(stamp == static_cast<uint32_t>(marked), "commit_ts",
                  format("COMMIT_TS 0x%08x, expected %llu (composite sample %llu, armed in cycle %lld)", stamp,
                         static_cast<unsigned long long>(marked),
                         static_cast<unsigned long long>(pending.commit.composite_index),
                         static_cast<long long>(pending.armed_cycle)));

  // the commit is over only once its marked sample left the predistorter
  uint64_t left = 2 * bench_.act.beats();
  checks().expect(left > marked, "commit_ts",
                  format("commit over while the predistorter had output only %llu samples, marked sample %llu",
                         static_cast<unsigned long long>(left), static_cast<unsigned long long>(marked)));

  uint32_t irq = read(HMP_IRQ_STATUS);
  checks().expect(irq & HMP_IRQ_COMMIT_DONE, "irq", format("COMMIT_DONE not set after a commit (IRQ_STATUS 0x%08x)", irq));

  // pulse tables
  for (int stage = 0; stage < 2; stage++) {
    bool any = false;
    for (bool written : pulse_written[stage]) any |= written;
    bool flip = pending.commit.table_flip[stage];
    table_err[stage] = any && !flip;
    if (flip) {
      pulse_shadow_known[stage] = table_valid[stage];
      table_valid[stage] = true;
    }
    pulse_written[stage].fill(false);
    if (table_err[stage]) {
      checks().expect(irq & HMP_IRQ_TABLE_ERR, "irq",
                      format("TABLE_ERR not set after a partly written table %d (IRQ_STATUS 0x%08x)", stage + 1, irq));
    }
  }
  status = read(HMP_STATUS);
  for (int stage = 0; stage < 2; stage++) {
    checks().expect(((status & HMP_STATUS_TABLE_ERR(stage)) != 0) == table_err[stage], "status",
                    format("STATUS 0x%08x after a commit: TABLE_ERR%d expected %d", status, stage + 1, table_err[stage]));
    checks().expect(((status & HMP_STATUS_TABLE_VALID(stage)) != 0) == table_valid[stage], "status",
                    format("STATUS 0x%08x after a commit: TABLE_VALID%d expected %d", status, stage + 1,
                           table_valid[stage]));
  }
  clear_irq(HMP_IRQ_COMMIT_DONE | HMP_IRQ_TABLE_ERR);
  return true;
}

void Firmware::clear_irq(uint32_t bits) { write(HMP_IRQ_STATUS, bits); }

void Firmware::load_lut(const hmp::LutBank& bank) {
  const uint32_t field = (1u << hmp::kLutWidth) - 1u;
  for (size_t branch = 0; branch < bank.size(); branch++) {
    for (size_t entry = 0; entry < bank[branch].size(); entry++) {
      // bits [15:14] and [31:30] are ignored, so they carry a pattern that changes from entry to entry
      const hmp::Iq& value = bank[branch][entry];
      const uint32_t spare = static_cast<uint32_t>(branch * 5 + entry * 3);
      const uint32_t word = (static_cast<uint32_t>(value.i) & field) | ((spare & 3u) << 14) |
                            ((static_cast<uint32_t>(value.q) & field) << 16) | (((spare >> 2) & 3u) << 30);
      write(HMP_LUT_ENTRY(branch, entry), word);
      lut_shadow[branch][entry] = hmp::Iq{hmp::lut_component(word), hmp::lut_component(word >> 16)};
      lut_written[branch][entry] = true;
    }
  }
  bool all = true;
  for (const auto& branch : lut_written) {
    for (bool written : branch) all &= written;
  }
  if (all) lut_stale = false;
}

bool Firmware::lut_swap() {
  uint32_t value = (dpd_enable ? HMP_DPD_ENABLE : 0u) | HMP_DPD_LUT_SWAP;
  ApbResult result = access(true, HMP_DPD_CTRL, value);
  if (lut_stale) {
    checks().expect(result.slverr, "pslverr", "LUT_SWAP while the shadow bank is stale was accepted");
    return false;
  }
  if (!checks().expect(!result.slverr, "lut_swap", "LUT_SWAP with a fully written shadow bank got PSLVERR")) {
    return false;
  }
  ActChange change;
  change.kind = hmp::ActEvent::kSwap;
  change.bank = lut_shadow;
  change.setup_cycle = result.setup_cycle;
  change.complete_cycle = result.complete_cycle;

  int64_t start = bench_.cycle();
  uint32_t irq = 0;
  while (!((irq = read(HMP_IRQ_STATUS)) & HMP_IRQ_SWAP_DONE)) {
    if (bench_.cycle() - start > 5000) {
      checks().miss("lut_swap", "SWAP_DONE not set 5000 cycles after LUT_SWAP");
      break;
    }
  }
  if (irq & HMP_IRQ_SWAP_DONE) {
    change.swap_ts = read(HMP_SWAP_TS);
    change.swap_ts_read = true;
    clear_irq(HMP_IRQ_SWAP_DONE);
  }
  act_changes.push_back(change);
  lut_active_valid = true;
  return true;
}

void Firmware::set_dpd_enable(bool enable) {
  uint32_t value = enable ? HMP_DPD_ENABLE : 0u;
  ApbResult result = access(true, HMP_DPD_CTRL, value);
  if (enable && !lut_active_valid) {
    checks().expect(result.slverr, "pslverr", "DPD_CTRL.ENABLE before any LUT swap was accepted");
    return;
  }
  if (!checks().expect(!result.slverr, "apb", format("DPD_CTRL write of 0x%08x got PSLVERR", value))) return;
  if (enable != dpd_enable) {
    ActChange change;
    change.kind = hmp::ActEvent::kEnable;
    change.enable = enable;
    change.setup_cycle = result.setup_cycle;
    change.complete_cycle = result.complete_cycle;
    act_changes.push_back(change);
  }
  dpd_enable = enable;
}

void Firmware::program_histogram(bool dac_source, int shift, uint32_t pairs) {
  write(HMP_HIST_CTRL, HMP_HIST_SHIFT(shift) | (dac_source ? HMP_HIST_SRC_DAC : 0u));
  write(HMP_HIST_LEN, pairs);
}

void Firmware::start_histogram(bool dac_source, int shift, uint32_t pairs, bool programmed) {
  if (!programmed) program_histogram(dac_source, shift, pairs);
  uint32_t guard = read(HMP_GUARD_CTRL) & (HMP_GUARD_ENABLE | HMP_GUARD_WINDOW_LOG2(31));
  ApbResult result = access(true, HMP_GUARD_CTRL, guard | HMP_GUARD_HIST_START);
  checks().expect(!result.slverr, "apb", "GUARD_CTRL.HIST_START got PSLVERR");
  HistRequest request;
  request.dac_source = dac_source;
  request.shift = shift;
  request.pairs = pairs;
  request.setup_cycle = result.setup_cycle;
  request.complete_cycle = result.complete_cycle;
  histograms.push_back(request);
}

bool Firmware::wait_histogram(int64_t timeout_cycles) {
  HistRequest& request = histograms.back();
  int64_t start = bench_.cycle();
  while (!(read(HMP_HIST_STATUS) & HMP_HIST_DONE)) {
    if (bench_.cycle() - start > timeout_cycles) {
      checks().miss("histogram", "HIST_DONE not set in time");
      return false;
    }
    bench_.run(64);
  }
  uint32_t irq = read(HMP_IRQ_STATUS);
  checks().expect(irq & HMP_IRQ_HIST_DONE, "irq", format("HIST_DONE interrupt not set (IRQ_STATUS 0x%08x)", irq));
  request.ts = read(HMP_HIST_TS);
  for (int bin = 0; bin < 32; bin++) request.bins[bin] = read(HMP_HIST_BIN(bin));
  request.done = true;
  clear_irq(HMP_IRQ_HIST_DONE);
  return true;
}

void Firmware::set_guard_limits(const hmp::GuardLimits& limits, uint32_t ramp_step) {
  write(HMP_GUARD_POWER_LIMIT, limits.power_limit);
  write(HMP_GUARD_PEAK_LIMIT, limits.peak_limit);
  write(HMP_GUARD_PEAK_COUNT, limits.peak_count);
  write(HMP_GUARD_RAMP_STEP, ramp_step);
  guard_limits = limits;
  guard_ramp_step = ramp_step;
}

void Firmware::guard_action(GuardAction::Kind kind) {
  uint32_t value = HMP_GUARD_ENABLE | HMP_GUARD_WINDOW_LOG2(guard_limits.window_log2);
  if (kind == GuardAction::kDisable) value = HMP_GUARD_WINDOW_LOG2(guard_limits.window_log2);
  if (kind == GuardAction::kMute) value |= HMP_GUARD_MUTE;
  if (kind == GuardAction::kRelease) value |= HMP_GUARD_RELEASE;
  ApbResult result = access(true, HMP_GUARD_CTRL, value);
  checks().expect(!result.slverr, "apb", format("GUARD_CTRL write of 0x%08x got PSLVERR", value));
  GuardAction action;
  action.kind = kind;
  action.limits = guard_limits;
  action.ramp_step = guard_ramp_step;
  action.setup_cycle = result.setup_cycle;
  action.complete_cycle = result.complete_cycle;
  guard_actions.push_back(action);
  guard_enabled = kind != GuardAction::kDisable;
}

static const uint32_t kSnapshotRegisters[] = {
    HMP_ID, HMP_PARAMS, HMP_CTRL, HMP_STATUS, HMP_IRQ_STATUS, HMP_IRQ_ENABLE, HMP_COMMIT_TS, HMP_SWAP_TS,
    HMP_UNDERFLOW0, HMP_UNDERFLOW1, HMP_CAR_ENABLE, HMP_CAR0_FREQ, HMP_CAR1_FREQ, HMP_CAR0_GAIN, HMP_CAR1_GAIN,
    HMP_CFR_CTRL, HMP_CFR1_THRESH, HMP_CFR2_THRESH, HMP_CFR1_CLIP_COUNT, HMP_CFR2_CLIP_COUNT, HMP_DPD_CTRL,
    HMP_DPD_GOUT, HMP_DPD_STATUS, HMP_DAC_SAT_COUNT, HMP_GUARD_CTRL, HMP_GUARD_POWER_LIMIT, HMP_GUARD_PEAK_LIMIT,
    HMP_GUARD_PEAK_COUNT, HMP_GUARD_RAMP_STEP, HMP_GUARD_STATUS, HMP_GUARD_TRIP_COUNT, HMP_HIST_CTRL, HMP_HIST_LEN,
    HMP_HIST_STATUS, HMP_HIST_TS};

// with traffic running, the event counters and interrupt bits move on their own and are left out
std::map<uint32_t, uint32_t> Firmware::snapshot(bool with_tables, bool traffic) {
  static const uint32_t kMoving[] = {HMP_IRQ_STATUS, HMP_UNDERFLOW0, HMP_UNDERFLOW1, HMP_CFR1_CLIP_COUNT,
                                     HMP_CFR2_CLIP_COUNT, HMP_DAC_SAT_COUNT, HMP_GUARD_TRIP_COUNT};
  std::map<uint32_t, uint32_t> values;
  for (uint32_t address : kSnapshotRegisters) values[address] = read(address);
  if (traffic) {
    for (uint32_t address : kMoving) values.erase(address);
  }
  for (uint32_t bin = 0; bin < 32; bin++) values[HMP_HIST_BIN(bin)] = read(HMP_HIST_BIN(bin));
  if (with_tables) {
    for (int stage = 0; stage < 2; stage++) {
      for (uint32_t tap = 0; tap < HMP_PULSE_TAPS; tap++) {
        values[HMP_PULSE_TAP(stage, tap)] = read(HMP_PULSE_TAP(stage, tap));
      }
    }
  }
  return values;
}

void Firmware::compare_snapshot(const std::map<uint32_t, uint32_t>& before, const std::string& context) {
  bool with_tables = before.count(HMP_PULSE_TAP(0, 0)) != 0;
  std::map<uint32_t, uint32_t> after = snapshot(with_tables);
  for (const auto& [address, value] : before) {
    checks().expect(after[address] == value, "side_effect",
                    format("%s: 0x%04x read 0x%08x before and 0x%08x after", context.c_str(), address, value,
                           after[address]));
  }
}

}  // namespace sim
