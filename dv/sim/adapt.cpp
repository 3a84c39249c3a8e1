#include "adapt.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <sys/stat.h>

#include "check.h"
#include "hmp_regs.h"
#include "hmp_stimulus.h"
#include "signals.h"

namespace sim {

namespace {

constexpr uint32_t kAllInterrupts = 0x3FF;
constexpr int64_t kPollCycles = 64;
constexpr int64_t kSwapDoneCycles = 5000;

// budgets of the default build, used for every build
constexpr uint32_t kBudgetAlign = 60000;
constexpr uint32_t kBudgetAccum = 600000;
constexpr uint32_t kBudgetSolve = 40000;
constexpr uint32_t kBudgetBuild = 4000;
constexpr uint32_t kBudgetSequencing = 2000;
constexpr uint32_t kBudgetIteration = 768000;
constexpr uint32_t kCaptureSlack = 128;

int32_t sign_extend(uint32_t value, int bits) {
  uint32_t mask = 1u << (bits - 1);
  value &= (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  return static_cast<int32_t>((value ^ mask) - mask);
}

uint64_t pack_obs(const std::array<int32_t, 2>& first, const std::array<int32_t, 2>& second) {
  auto field = [](int32_t value) { return static_cast<uint64_t>(value) & 0x3FFFu; };
  return field(first[0]) | (field(first[1]) << 14) | (field(second[0]) << 28) | (field(second[1]) << 42);
}

hmp::Iq unpack(uint32_t word) {
  hmp::Iq sample;
  sample.i = static_cast<int16_t>(word & 0xFFFFu);
  sample.q = static_cast<int16_t>(word >> 16);
  return sample;
}

// LUT entry of the build port, I in [13:0] and Q in [29:16] as in the LUT window
hmp::Iq unpack_lut(uint32_t word) {
  hmp::Iq entry;
  entry.i = hmp::lut_component(word);
  entry.q = hmp::lut_component(word >> 16);
  return entry;
}

// peak magnitude R of y' over ALIGN_RANGE
int64_t peak_of(const std::vector<hmp::Iq>& aligned, int n_first, int n_last) {
  uint32_t peak = 0;
  for (int n = std::max(0, n_first); n <= n_last && n < static_cast<int>(aligned.size()); n++) {
    peak = std::max(peak, hmp::magnitude(aligned[static_cast<size_t>(n)]));
  }
  return peak;
}

std::string reject_name(uint32_t reason) {
  static const char* names[] = {"NONE", "SATURATED", "SILENT", "RESTART_LIMIT", "ALIGN_RANGE",
                                "PIVOT", "GAIN_BOUND", "GUARD", "ABORTED", "LUT_OVERFLOW", "COEF_RANGE"};
  return reason < 11 ? names[reason] : format("reason %u", reason);
}

std::string vector_text(const CoefVector& values) {
  std::string text = "[";
  for (size_t index = 0; index < values.size(); index++) {
    text += format("%s[%d, %d]", index ? ", " : "", values[index].i, values[index].q);
  }
  return text + "]";
}

// the two captures and coef.json of an iteration folder, as check_coef.py reads them
void write_coef_inputs(const std::string& directory, const std::vector<hmp::Iq>& reference,
                       const std::vector<hmp::Iq>& observation, const std::string& json) {
  bool written = write_iq16(directory + "/ref.iq16", reference) && write_iq16(directory + "/obs.iq16", observation);
  FILE* file = std::fopen((directory + "/coef.json").c_str(), "w");
  if (file != nullptr) {
    written &= std::fwrite(json.data(), 1, json.size(), file) == json.size();
    std::fclose(file);
  } else {
    written = false;
  }
  checks().expect(written, "dump", "could not write the iteration files into " + directory);
}

}  // namespace

std::string reject_text(uint32_t reason) { return reject_name(reason); }

// PA and observation model between dac_data and obs_data
class Adapt::ObsPath {
 public:
  ObsPath(const hmp::PaModel& model, double backoff, const hmp::ObsConfig& config)
      : pa(model), backoff_db(backoff), stream(config), random(config.seed * 7 + 5) {}

  struct Force {
    ObsForce kind;
    int64_t from;
    int64_t to;
  };

  hmp::PaModel pa;
  double backoff_db;
  hmp::PaModel::State state;
  hmp::ObsStream stream;
  std::mt19937_64 random;
  bool pair_ready = false;
  uint64_t pair = 0;
  std::vector<Force> forces;
  std::vector<std::pair<int64_t, int64_t>> gaps;
  double gap_probability = 0.0;
  int gap_max = 0;
  int64_t gap_left = 0;

  double scale_at(int64_t cycle) const {
    double scale = 1.0;
    for (const auto& force : forces) {
      if (cycle < force.from || cycle >= force.to) continue;
      if (force.kind == ObsForce::kSaturate) scale = 16.0;
      if (force.kind == ObsForce::kSilent) scale = 1.0 / 256.0;
    }
    return scale;
  }

  bool gap_at(int64_t cycle) {
    for (const auto& [from, length] : gaps) {
      if (cycle >= from && cycle < from + length) return true;
    }
    if (gap_left > 0) {
      gap_left--;
      return true;
    }
    if (gap_probability > 0.0 && gap_max > 0) {
      std::uniform_real_distribution<double> chance(0.0, 1.0);
      if (chance(random) < gap_probability) {
        std::uniform_int_distribution<int> length(1, gap_max);
        gap_left = length(random) - 1;
        return true;
      }
    }
    return false;
  }
};

static std::string last_cycles_text = "none, no adaptation ran";

std::string adaptation_cycles_text() { return last_cycles_text; }

Adapt::Adapt(Context& context) : context_(context) {
  const hmp::Params& params = context.params;
  shadow_.assign(2 * params.mem_depth, std::vector<hmp::Iq>(params.lut_entries));
  hmp::PaModel pa(setup_.pa);
  pa.set_reference_rms(1.0);
  path_ = std::make_unique<ObsPath>(pa, setup_.backoff_db, setup_.obs);
  Bench& bench = context.bench;
  bench.drive_observation = [this](int64_t cycle, bool& tdd, bool& valid, uint64_t& data) {
    drive(cycle, tdd, valid, data);
  };
  bench.on_dac_pair = [this](int64_t cycle, uint64_t data) { dac_pair(cycle, data); };
  bench.on_lut_port = [this](int64_t cycle, bool write, int branch, int entry, uint32_t data, bool mark_stale,
                             bool build_pass, bool swap_req, bool swap_ack) {
    lut_port(cycle, write, branch, entry, data, mark_stale, build_pass, swap_req, swap_ack);
  };
}

Adapt::~Adapt() {
  Bench& bench = context_.bench;
  bench.drive_observation = nullptr;
  bench.on_dac_pair = nullptr;
  bench.on_lut_port = nullptr;
}

// port drivers

void Adapt::drive(int64_t cycle, bool& tdd, bool& valid, uint64_t& data) {
  switch (tdd_mode_) {
    case TddMode::kLevel:
      tdd = tdd_level_;
      break;
    case TddMode::kBursts:
      tdd = cycle >= tdd_origin_ && (cycle - tdd_origin_) % (tdd_on_ + tdd_off_) < tdd_on_;
      break;
    case TddMode::kFall:
      tdd = cycle < tdd_origin_ || cycle >= tdd_origin_ + tdd_off_;
      break;
  }

  // the PA is off while tdd_tx_on is low, so the observation carries noise and DC only
  ObsPath& path = *path_;
  std::array<std::complex<double>, 2> output{};
  if (path.pair_ready) {
    for (int lane = 0; lane < 2; lane++) {
      hmp::Iq sample = unpack(static_cast<uint32_t>(path.pair >> (32 * lane)));
      output[lane] = path.pa.step(path.state, sample, path.backoff_db);
      if (!tdd) output[lane] = 0.0;
    }
    path.pair_ready = false;
  }
  double scale = path.scale_at(cycle);
  std::array<int32_t, 2> first = path.stream.step(output[0], scale);
  std::array<int32_t, 2> second = path.stream.step(output[1], scale);
  data = pack_obs(first, second);
  valid = !path.gap_at(cycle);

  // a reset ends every run and build and starts the records again
  if (cycle == 0) {
    obs_data_.clear();
    obs_valid_.clear();
    tdd_.clear();
    abort_cycles_.clear();
    trip_cycles_.clear();
    context_.firmware.obs_ctrl_writes.clear();
    capture_ts_seen_.clear();
    dc_ = hmp::DcEstimate();
    dc_cycle_ = 0;
    builds_.clear();
    captures_.clear();
    iterations_.clear();
    expect_build_ = false;
    swap_req_ = false;
    swap_req_cycle_ = -1;
    pending_swap_ts_ = 0;
  }
  if (cycle == static_cast<int64_t>(obs_data_.size())) {
    obs_data_.push_back(data);
    obs_valid_.push_back(valid);
    tdd_.push_back(tdd);
  }
}

void Adapt::dac_pair(int64_t cycle, uint64_t data) {
  (void)cycle;
  path_->pair = data;
  path_->pair_ready = true;
}

void Adapt::lut_port(int64_t cycle, bool write, int branch, int entry, uint32_t data, bool mark_stale,
                     bool build_pass, bool swap_req, bool swap_ack) {
  const hmp::Params& params = context_.params;
  if (write || mark_stale || build_pass) {
    if (!checks().expect(expect_build_, "lut_build",
                         format("cycle %lld: LUT build port active (write %d, stale %d, pass %d) with no run or "
                                "build started",
                                static_cast<long long>(cycle), write, mark_stale, build_pass))) {
      return;
    }
    if (builds_.empty() || builds_.back().swap_ack_cycle >= 0 || builds_.back().stale) {
      builds_.emplace_back();
      builds_.back().adaptation = !build_mode_;
    }
  }
  if (write) {
    BuildRecord& build = builds_.back();
    if (build.first_write_cycle < 0) build.first_write_cycle = cycle;
    build.writes++;
    bool inside = branch >= 0 && branch < 2 * params.mem_depth && entry >= 0 && entry < params.lut_entries;
    if (checks().expect(inside, "lut_build",
                        format("cycle %lld: build write to branch %d entry %d, beyond the built LUT",
                               static_cast<long long>(cycle), branch, entry))) {
      shadow_[branch][entry] = unpack_lut(data);
    }
  }
  if (mark_stale) builds_.back().stale = true;
  if (build_pass) builds_.back().passed = true;
  if (swap_req && !swap_req_) swap_req_cycle_ = cycle;
  swap_req_ = swap_req;

  // LUT_SWAP over APB is acknowledged on the same port, and Firmware records it
  if (swap_ack && expect_build_) swap_seen(swap_req_cycle_ >= 0 ? swap_req_cycle_ : cycle, cycle);
  if (swap_ack) swap_req_cycle_ = -1;
}

void Adapt::swap_seen(int64_t req_cycle, int64_t ack_cycle) {
  if (builds_.empty()) builds_.emplace_back();
  BuildRecord& build = builds_.back();
  checks().expect(build.swap_ack_cycle < 0, "lut_build",
                  format("cycle %lld: second swap acknowledge for one build", static_cast<long long>(ack_cycle)));
  checks().expect(!build.stale, "lut_build",
                  format("cycle %lld: swap of a build that marked the shadow stale", static_cast<long long>(ack_cycle)));
  build.swap_req_cycle = req_cycle;
  build.swap_ack_cycle = ack_cycle;
  build.bank = shadow_;

  Firmware& firmware = context_.firmware;
  ActChange change;
  change.kind = hmp::ActEvent::kSwap;
  change.bank = shadow_;
  change.setup_cycle = req_cycle;
  change.complete_cycle = ack_cycle;
  change.sequencer = true;
  firmware.act_changes.push_back(change);
  firmware.lut_shadow = shadow_;
  for (auto& branch : firmware.lut_written) branch.assign(branch.size(), false);
  firmware.lut_stale = false;
  firmware.lut_active_valid = true;
  pending_swap_ts_++;
  swap_req_cycle_ = -1;
}

// SWAP_TS of the oldest sequencer swap that has none yet
void Adapt::record_swap_ts() {
  Firmware& firmware = context_.firmware;
  uint32_t stamp = firmware.read(HMP_SWAP_TS);
  firmware.clear_irq(HMP_IRQ_SWAP_DONE);
  for (auto& change : firmware.act_changes) {
    if (change.sequencer && !change.swap_ts_read) {
      change.swap_ts = stamp;
      change.swap_ts_read = true;
      pending_swap_ts_ = std::max(0, pending_swap_ts_ - 1);
      return;
    }
  }
  checks().miss("lut_build", format("SWAP_DONE with SWAP_TS %u but no swap acknowledge seen on the build port", stamp));
}

// tdd_tx_on and the observation path

void Adapt::tdd_always(bool on) {
  tdd_mode_ = TddMode::kLevel;
  tdd_level_ = on;
}

void Adapt::tdd_bursts(int64_t on_cycles, int64_t off_cycles) {
  tdd_mode_ = TddMode::kBursts;
  tdd_origin_ = context_.bench.cycle() + 1;
  tdd_on_ = std::max<int64_t>(1, on_cycles);
  tdd_off_ = std::max<int64_t>(0, off_cycles);
}

void Adapt::tdd_fall(int64_t cycle, int64_t off_cycles) {
  tdd_mode_ = TddMode::kFall;
  tdd_origin_ = cycle;
  tdd_off_ = off_cycles;
}

void Adapt::pa_step(uint64_t sample, const std::string& name) {
  path_->pa.change_at(sample, name);
  checks().note(format("PA: coefficients %s from DAC sample %llu", name.c_str(), static_cast<unsigned long long>(sample)));
}

void Adapt::obs_config(const hmp::ObsConfig& config) { path_->stream.configure(config); }

void Adapt::obs_force(ObsForce kind, int64_t from_cycle, int64_t to_cycle) {
  path_->forces.push_back({kind, from_cycle, to_cycle});
}

void Adapt::obs_gap(int64_t cycle, int64_t length) { path_->gaps.push_back({cycle, length}); }

void Adapt::obs_random_gaps(double probability, int max_length) {
  path_->gap_probability = probability;
  path_->gap_max = max_length;
}

const hmp::PaModel& Adapt::pa() const { return path_->pa; }

// samples from v at the predistorter output to the observation port: the guard, one cycle of port
// registration in the bench and the observation delay
double Adapt::loop_delay() const {
  const Bench& bench = context_.bench;
  uint64_t pairs = std::min<uint64_t>(bench.act.beats(), bench.dac.beats());
  if (pairs < 8) return -1.0;
  int64_t guard = bench.dac.beat_cycle[pairs - 1] - bench.act.beat_cycle[pairs - 1];
  const hmp::ObsConfig& config = path_->stream.config();
  return 2.0 * static_cast<double>(guard) + 2.0 + config.delay + config.fraction;
}

// scenario frame

bool Adapt::start(const AdaptSetup& setup) {
  setup_ = setup;
  Bench& bench = context_.bench;
  Firmware& firmware = context_.firmware;
  const hmp::Params& params = context_.params;
  bench.reset(setup.reset_cycles);
  firmware.check_identity(context_.options.params_text);
  firmware.write(HMP_IRQ_ENABLE, kAllInterrupts);
  firmware.irq_enable = kAllInterrupts;
  if (setup.dc_shift >= 0) firmware.write(HMP_OBS_CTRL, HMP_OBS_DC_ENABLE | HMP_OBS_DC_SHIFT(setup.dc_shift));

  // stimulus, CFR threshold and the drive level without predistortion from the model
  int carriers = std::min(setup.carriers, params.num_carriers);
  double offsets[2] = {0.0, 0.0};
  double widths[2] = {18e6, 18e6};
  int subcarriers = 1200;
  double rms_dbfs = setup.rms_dbfs;
  if (carriers == 2) {
    offsets[0] = -6e6;
    offsets[1] = 6e6;
    widths[0] = widths[1] = 9e6;
    subcarriers = 600;
    rms_dbfs -= 3.0;
  } else if (setup.occupied_hz > 0.0) {
    subcarriers = 2 * static_cast<int>(std::lround(setup.occupied_hz / (2.0 * hmp::kSubcarrierSpacing)));
    widths[0] = subcarriers * hmp::kSubcarrierSpacing;
  }
  carrier_text_.clear();
  int64_t length = setup.composite_samples > 0 ? setup.composite_samples : 400000;
  std::vector<hmp::Iq> source[2];
  for (int carrier = 0; carrier < carriers; carrier++) {
    uint64_t seed = context_.options.seed * 1000 + 7 * carrier + 3;
    source[carrier] = ofdm(subcarriers, static_cast<size_t>(length) + 4096, rms_dbfs, seed);
    bench.carrier[carrier].set_source(source[carrier]);
    bench.carrier[carrier].set_gaps(0.0, 0);
  }
  hmp::CarrierConfig config;
  for (int carrier = 0; carrier < carriers; carrier++) {
    config.enable[carrier] = true;
    config.freq[carrier] = nco_word(offsets[carrier]);
    config.gain[carrier] = hmp::kUnityGain;
  }
  hmp::CarrierModel carrier_model(params);
  hmp::InterpModel interp_model;
  carrier_model.commit(config);
  std::vector<hmp::Iq> interp;
  for (size_t index = 0; index < 12000; index++) {
    hmp::SlotInput input;
    for (int carrier = 0; carrier < carriers; carrier++) {
      input.present[carrier] = true;
      input.sample[carrier] = source[carrier][index];
    }
    for (const hmp::Iq& sample : interp_model.step(carrier_model.step(input))) interp.push_back(sample);
  }
  threshold_ = setup.cfr ? make_threshold(setup.papr_db, rms(interp, 1000)) : 0xFFFFu;
  std::vector<double> offset_list(offsets, offsets + carriers);
  std::vector<double> width_list(widths, widths + carriers);
  hmp::PulseTable pulse = make_pulse(offset_list, width_list);
  hmp::CfrEvent event;
  event.config.enable = true;
  event.config.thresh = threshold_;
  event.table_flip = true;
  event.table = pulse;
  std::vector<hmp::Iq> stage = interp;
  for (int index = 0; index < 2 && setup.cfr; index++) stage = hmp::run_cfr_stage(params, stage, {event}).out;
  drive_rms_ = rms(stage, 1000) * setup.gain_out / static_cast<double>(hmp::kUnityGain);
  for (int carrier = 0; carrier < carriers; carrier++) {
    carrier_text_ += format(" --carrier %.0f:%.0f", offsets[carrier], widths[carrier]);
  }
  carriers_ = carriers;

  hmp::PaModel pa(setup.pa);
  pa.set_reference_rms(drive_rms_);
  path_ = std::make_unique<ObsPath>(pa, setup.backoff_db, setup.obs);
  tdd_always(true);
  checks().note(format("observation path: PA %s, 1 dB compression %.2f dB above %.1f LSB rms at the DAC without "
                       "predistortion, delay %d samples and %.3f, gain %.3f%+.3fj, DC %.1f%+.1fj, noise %.2f LSB",
                       setup.pa.c_str(), setup.backoff_db, drive_rms_, setup.obs.delay, setup.obs.fraction,
                       setup.obs.gain.real(), setup.obs.gain.imag(), setup.obs.dc_offset.real(),
                       setup.obs.dc_offset.imag(), setup.obs.noise_rms));

  // identity LUT from the reset c_new, as firmware does before ENABLE
  if (setup.identity == AdaptSetup::Identity::kApb) {
    firmware.load_lut(hmp::identity_bank(params));
    firmware.lut_swap();
    firmware.set_dpd_enable(true);
  }
  bool live = true;
  if (setup.identity == AdaptSetup::Identity::kBuild) {
    live = checks().expect(start_build(), "adapt", "BUILD of the identity LUT after reset got PSLVERR");
    if (live) {
      RunEnd end = wait_end(50000);
      live = checks().expect(end.done, "adapt", format("BUILD of the identity LUT did not end with a swap (%s)",
                                                       end.timeout ? "timeout" : reject_name(end.reason).c_str()));
    }
    if (live) firmware.set_dpd_enable(true);
  }
  if (!live) return false;

  // traffic
  for (int carrier = 0; carrier < carriers; carrier++) {
    firmware.set_carrier(carrier, config.freq[carrier], config.gain[carrier]);
    if (!setup.cfr) continue;
    firmware.load_pulse(0, pulse);
    firmware.load_pulse(1, pulse);
  }
  firmware.set_cfr(setup.cfr ? 3u : 0u, threshold_, threshold_);
  if (setup.gain_out != hmp::kUnityGain) firmware.set_gain_out(setup.gain_out);
  firmware.set_carrier_enable(carriers == 2 ? 3u : 1u);
  firmware.commit();
  firmware.wait_commit();
  first_composite_ = bench.commits().back().commit.composite_index;

  // OBS_DELAY leaves the residual lag to the alignment
  double loop = loop_delay();
  int64_t coarse = static_cast<int64_t>(std::floor(loop)) - setup.residual_lag;
  obs_delay_ = static_cast<uint32_t>(std::max<int64_t>(0, std::min<int64_t>(4094, coarse)) & ~int64_t{1});
  firmware.write(HMP_OBS_DELAY, obs_delay_);
  firmware.write(HMP_GAIN_BOUND, setup.gain_bound);
  checks().note(format("loop delay from v to obs_data %.3f samples, OBS_DELAY %u", loop, obs_delay_));
  return true;
}

void Adapt::run(int64_t cycles) { context_.bench.run(cycles); }

Expected Adapt::finish() {
  Bench& bench = context_.bench;
  last_composite_ = bench.slots.size();
  FinalCounts counts = drain_counts(context_, false);
  Expected expected = context_.scoreboard.check(counts);

  // reference captures against the model's branch sum
  const std::vector<hmp::Iq>& v = expected.act.v;
  for (const auto& capture : captures_) {
    uint64_t wrong = 0;
    uint64_t first_wrong = 0;
    for (size_t index = 0; index < capture.samples.size(); index++) {
      uint64_t sample = capture.ts + index;
      bool good = sample < v.size() && v[sample] == capture.samples[index];
      if (!good && wrong++ == 0) first_wrong = index;
    }
    checks().expect(wrong == 0, "capture",
                    format("reference capture from CAPTURE_TS %llu: %llu of %zu samples differ from the model's "
                           "branch sum v, first at capture sample %llu (seen %s, expected %s)",
                           static_cast<unsigned long long>(capture.ts), static_cast<unsigned long long>(wrong),
                           capture.samples.size(), static_cast<unsigned long long>(first_wrong),
                           wrong ? iq_text(capture.samples[first_wrong]).c_str() : "-",
                           wrong && capture.ts + first_wrong < v.size() ? iq_text(v[capture.ts + first_wrong]).c_str()
                                                                         : "-"));
  }
  return expected;
}

// firmware

bool Adapt::start_adapt(int iterations, uint32_t mu) {
  Firmware& firmware = context_.firmware;
  uint32_t value = (firmware.dpd_enable ? HMP_DPD_ENABLE : 0u) | HMP_DPD_ADAPT | HMP_DPD_ITER_COUNT(iterations) |
                   HMP_DPD_MU(mu);
  ApbResult result = firmware.access(true, HMP_DPD_CTRL, value);
  if (result.slverr) return false;
  expect_build_ = true;
  build_mode_ = false;
  run_start_cycle_ = result.complete_cycle;
  return true;
}

bool Adapt::start_build() {
  Firmware& firmware = context_.firmware;
  uint32_t value = (firmware.dpd_enable ? HMP_DPD_ENABLE : 0u) | HMP_DPD_BUILD;
  ApbResult result = firmware.access(true, HMP_DPD_CTRL, value);
  if (result.slverr) return false;
  expect_build_ = true;
  build_mode_ = true;
  run_start_cycle_ = result.complete_cycle;
  return true;
}

bool Adapt::abort() {
  Firmware& firmware = context_.firmware;
  uint32_t value = (firmware.dpd_enable ? HMP_DPD_ENABLE : 0u) | HMP_DPD_ABORT;
  ApbResult result = firmware.access(true, HMP_DPD_CTRL, value);
  if (!result.slverr) abort_cycles_.push_back(result.complete_cycle);
  return !result.slverr;
}

uint32_t Adapt::phase() { return HMP_ADAPT_PHASE(context_.firmware.read(HMP_ADAPT_STATUS)); }

int Adapt::iteration() { return static_cast<int>(HMP_ADAPT_ITERATION(context_.firmware.read(HMP_ADAPT_STATUS))); }

uint32_t Adapt::last_reject() { return HMP_DPD_STATUS_LAST_REJECT(context_.firmware.read(HMP_DPD_STATUS)); }

void Adapt::record_capture_stamp() {
  uint32_t stamp = context_.firmware.read(HMP_CAPTURE_TS);
  if (stamp != 0 && (capture_ts_seen_.empty() || capture_ts_seen_.back() != stamp)) capture_ts_seen_.push_back(stamp);
}

void Adapt::record_trip(int64_t cycle) { trip_cycles_.push_back(cycle); }

bool Adapt::busy() {
  return (context_.firmware.read(HMP_STATUS) & (HMP_STATUS_ADAPT_BUSY | HMP_STATUS_BUILD_BUSY)) != 0;
}

bool Adapt::wait_phase(uint32_t wanted, int64_t watchdog_cycles) {
  int64_t start = context_.bench.cycle();
  while (phase() != wanted) {
    if (context_.bench.cycle() - start > watchdog_cycles) {
      checks().miss("adapt", format("ADAPT_STATUS.PHASE never showed %u within %lld cycles", wanted,
                                    static_cast<long long>(watchdog_cycles)));
      return false;
    }
    context_.bench.run(8);
  }
  return true;
}

RunEnd Adapt::wait_end(int64_t watchdog_cycles) {
  Bench& bench = context_.bench;
  Firmware& firmware = context_.firmware;
  RunEnd end;
  end.start_cycle = run_start_cycle_;
  int64_t start = bench.cycle();
  for (;;) {
    uint32_t irq = firmware.read(HMP_IRQ_STATUS);
    if ((irq & HMP_IRQ_SWAP_DONE) && pending_swap_ts_ > 0) record_swap_ts();

    // every capture start, so that the DC replay can freeze the estimate where it was frozen
    uint32_t stamp = firmware.read(HMP_CAPTURE_TS);
    if (stamp != 0 && (capture_ts_seen_.empty() || capture_ts_seen_.back() != stamp)) capture_ts_seen_.push_back(stamp);

    if (irq & HMP_IRQ_ADAPT_REJECT) {
      end.rejected = true;
      break;
    }
    if (!build_mode_ && (irq & HMP_IRQ_ADAPT_DONE)) {
      end.done = true;
      break;
    }
    if (build_mode_ && !builds_.empty() && builds_.back().swap_ack_cycle >= run_start_cycle_ && !busy()) {
      end.done = true;
      break;
    }
    if (bench.cycle() - start > watchdog_cycles) {
      end.timeout = true;
      std::string port = "no build on the LUT build port";
      if (!builds_.empty() && builds_.back().first_write_cycle >= run_start_cycle_) {
        const BuildRecord& build = builds_.back();
        port = format("the LUT build port wrote %llu entries from cycle %lld, pass %d, stale %d, swap request %s",
                      static_cast<unsigned long long>(build.writes), static_cast<long long>(build.first_write_cycle),
                      build.passed, build.stale, swap_req_ ? "high" : "low");
      }
      checks().miss("adapt", format("%s started in cycle %lld: neither %s nor ADAPT_REJECT within %lld cycles "
                                    "(ADAPT_STATUS 0x%08x, IRQ_STATUS 0x%08x, %s)",
                                    build_mode_ ? "BUILD" : "ADAPT", static_cast<long long>(run_start_cycle_),
                                    build_mode_ ? "a swap" : "ADAPT_DONE", static_cast<long long>(watchdog_cycles),
                                    firmware.read(HMP_ADAPT_STATUS), irq, port.c_str()));
      break;
    }
    bench.run(kPollCycles);
  }
  end.end_cycle = bench.cycle();

  // a swap reaches the predistorter output a few cycles after the grant
  int64_t swap_wait = bench.cycle();
  while (pending_swap_ts_ > 0 && bench.cycle() - swap_wait < kSwapDoneCycles) {
    if (firmware.read(HMP_IRQ_STATUS) & HMP_IRQ_SWAP_DONE) {
      record_swap_ts();
    } else {
      bench.run(4);
    }
  }
  checks().expect(pending_swap_ts_ == 0, "lut_build",
                  format("%d swap(s) acknowledged on the build port without SWAP_DONE", pending_swap_ts_));
  pending_swap_ts_ = 0;

  uint32_t status = firmware.read(HMP_STATUS);
  end.reason = last_reject();
  uint32_t adapt_status = firmware.read(HMP_ADAPT_STATUS);
  end.iterations = static_cast<int>(HMP_ADAPT_ITERATION(adapt_status));
  for (const auto& build : builds_) end.swaps += build.swap_ack_cycle >= run_start_cycle_;
  if (!end.timeout) {
    checks().expect((status & (HMP_STATUS_ADAPT_BUSY | HMP_STATUS_BUILD_BUSY)) == 0, "adapt",
                    format("STATUS 0x%08x still busy after the run ended", status));
    checks().expect(HMP_ADAPT_PHASE(adapt_status) == HMP_PHASE_IDLE, "adapt",
                    format("ADAPT_STATUS 0x%08x not IDLE after the run ended", adapt_status));
    checks().expect(end.rejected == (end.reason != HMP_REJECT_NONE), "adapt",
                    format("run ended with %s but LAST_REJECT is %s", end.rejected ? "ADAPT_REJECT" : "no reject",
                           reject_name(end.reason).c_str()));
  }
  firmware.clear_irq(HMP_IRQ_ADAPT_DONE | HMP_IRQ_ADAPT_REJECT);
  expect_build_ = false;
  return end;
}

PhaseCycles Adapt::cycles() {
  Firmware& firmware = context_.firmware;
  PhaseCycles cycles;
  cycles.wait = firmware.read(HMP_CYCLES_WAIT);
  cycles.capture = firmware.read(HMP_CYCLES_CAPTURE);
  cycles.align = firmware.read(HMP_CYCLES_ALIGN);
  cycles.accum = firmware.read(HMP_CYCLES_ACCUM);
  cycles.solve = firmware.read(HMP_CYCLES_SOLVE);
  cycles.build = firmware.read(HMP_CYCLES_BUILD);
  cycles.iteration = firmware.read(HMP_CYCLES_ITER);
  return cycles;
}

AlignReport Adapt::align() {
  Firmware& firmware = context_.firmware;
  AlignReport report;
  uint32_t delay = firmware.read(HMP_ALIGN_DELAY);
  report.integer = HMP_ALIGN_INTEGER(delay);
  report.fraction = HMP_ALIGN_FRACTION(delay);
  report.gain = unpack(firmware.read(HMP_ALIGN_GAIN));
  uint32_t range = firmware.read(HMP_ALIGN_RANGE);
  report.n_first = static_cast<int>(HMP_ALIGN_N_FIRST(range));
  report.n_last = static_cast<int>(HMP_ALIGN_N_LAST(range));
  report.prescale = firmware.read(HMP_PRESCALE);
  report.capture_ts = firmware.read(HMP_CAPTURE_TS);
  report.capture_power = firmware.read(HMP_CAPTURE_POWER);
  report.capture_peak = firmware.read(HMP_CAPTURE_PEAK);
  report.capture_sat = firmware.read(HMP_CAPTURE_SAT);
  report.restarts = firmware.read(HMP_RESTART_COUNT);
  return report;
}

CoefVector Adapt::read_coef(uint32_t vector) {
  Firmware& firmware = context_.firmware;
  CoefVector values(static_cast<size_t>(8 * context_.params.mem_depth));
  for (size_t index = 0; index < values.size(); index++) {
    values[index].i = static_cast<int32_t>(firmware.read(HMP_COEF(vector, index, 0)));
    values[index].q = static_cast<int32_t>(firmware.read(HMP_COEF(vector, index, 1)));
  }
  return values;
}

bool Adapt::write_coef(uint32_t vector, const CoefVector& values) {
  Firmware& firmware = context_.firmware;
  bool ok = true;
  for (size_t index = 0; index < values.size(); index++) {
    ok &= !firmware.access(true, HMP_COEF(vector, index, 0), static_cast<uint32_t>(values[index].i)).slverr;
    ok &= !firmware.access(true, HMP_COEF(vector, index, 1), static_cast<uint32_t>(values[index].q)).slverr;
  }
  return ok;
}

std::vector<hmp::Iq> Adapt::read_capture(bool observation) {
  Firmware& firmware = context_.firmware;
  std::vector<hmp::Iq> samples(static_cast<size_t>(context_.params.capture_len));
  for (size_t index = 0; index < samples.size(); index++) {
    uint32_t address = observation ? HMP_OBS_CAPTURE(index) : HMP_REF_CAPTURE(index);
    samples[index] = unpack(firmware.read(address));
  }
  return samples;
}

// the specification's LUT build

LutBuild Adapt::horner(const CoefVector& coefficients, uint32_t gain_bound, int64_t peak) const {
  hmp::LutBuildResult result = hmp::lut_build(context_.params, coefficients, gain_bound, peak);
  LutBuild build;
  build.bank = result.bank;
  build.reason = result.overflow ? HMP_REJECT_LUT_OVERFLOW : (result.over_bound ? HMP_REJECT_GAIN_BOUND : HMP_REJECT_NONE);
  return build;
}

int64_t Adapt::capture_peak() {
  uint32_t range = context_.firmware.read(HMP_ALIGN_RANGE);
  return peak_of(read_capture(true), static_cast<int>(HMP_ALIGN_N_FIRST(range)), static_cast<int>(HMP_ALIGN_N_LAST(range)));
}

bool Adapt::check_lut(const CoefVector& c_cur, int64_t peak) {
  const hmp::Params& params = context_.params;
  const BuildRecord* last = nullptr;
  for (const auto& build : builds_) {
    if (build.swap_ack_cycle >= 0) last = &build;
  }
  if (!checks().expect(last != nullptr, "lut_build", "no swapped build to compare with c_cur")) return false;
  uint32_t bound = context_.firmware.read(HMP_GAIN_BOUND) & 0x3FFFFu;
  if (!last->adaptation) {
    peak = -1;
  } else if (peak < 0) {
    peak = capture_peak();
  }
  LutBuild expected = horner(c_cur, bound, peak);
  uint64_t entries = static_cast<uint64_t>(2 * params.mem_depth) * params.lut_entries;
  bool ok = checks().expect(last->writes >= entries, "lut_build",
                            format("the last swapped build wrote %llu entries, the LUT has %llu",
                                   static_cast<unsigned long long>(last->writes),
                                   static_cast<unsigned long long>(entries)));
  ok &= checks().expect(expected.reason == HMP_REJECT_NONE, "lut_build",
                        format("c_cur builds with %s by the specification's arithmetic, yet it was swapped in",
                               reject_name(expected.reason).c_str()));
  uint64_t wrong = 0;
  for (int branch = 0; branch < 2 * params.mem_depth; branch++) {
    for (int entry = 0; entry < params.lut_entries; entry++) {
      const hmp::Iq& seen = last->bank[branch][entry];
      const hmp::Iq& want = expected.bank[branch][entry];
      if (seen == want) continue;
      if (wrong++ < 8) {
        const Coef* c = &c_cur[static_cast<size_t>(4 * branch)];
        checks().miss("lut_build", format("branch %d entry %d: stimulus c_cur[%d..%d] = (%d,%d) (%d,%d) (%d,%d) (%d,%d), "
                                          "R %lld, expected %s by Horner, seen %s on the build port",
                                          branch, entry, 4 * branch, 4 * branch + 3, c[0].i, c[0].q, c[1].i, c[1].q,
                                          c[2].i, c[2].q, c[3].i, c[3].q, static_cast<long long>(peak),
                                          iq_text(want).c_str(), iq_text(seen).c_str()));
      }
    }
  }
  if (wrong > 8) checks().miss("lut_build", format("%llu entries differ in all", static_cast<unsigned long long>(wrong)));
  if (wrong == 0) checks().pass("lut_build", entries);
  return ok && wrong == 0;
}

CoefVector Adapt::damped(const CoefVector& cur, const CoefVector& ls, uint32_t mu) {
  return hmp::damped_update(cur, ls, mu);
}

// Last running cycle of a capture from k0: the first cycle with tdd_tx_on, obs_valid or the valid of v low, the
// completion of an ABORT write or the first TRIPPED cycle of a MUTE or of a recorded trip, else its nominal end.
// Guard limits that could trip inside the window leave it unknown unless a recorded trip follows them.
int64_t Adapt::capture_last_cycle(int64_t k0, int64_t nominal_last, bool& known) const {
  const Bench& bench = context_.bench;
  uint64_t pair = bench.act.beats_before(k0);
  int64_t last = nominal_last;
  for (int64_t cycle = k0; cycle <= nominal_last; cycle++) {
    size_t index = static_cast<size_t>(cycle);
    uint64_t beat = pair + static_cast<uint64_t>(cycle - k0);
    bool v_valid = beat < bench.act.beats() && bench.act.beat_cycle[beat] == cycle;
    bool dropped = index >= tdd_.size() || !tdd_[index] || !obs_valid_[index] || !v_valid;
    if (dropped) {
      last = cycle;
      break;
    }
  }
  for (int64_t cycle : abort_cycles_) {
    if (cycle >= k0 && cycle < last) last = cycle;
  }
  // a MUTE write completing in w sets TRIPPED from w + 1, and a measured trip is placed only when recorded
  known = true;
  for (int64_t cycle : trip_cycles_) {
    if (cycle >= k0 && cycle < last) last = cycle;
  }
  for (const auto& action : context_.firmware.guard_actions) {
    int64_t tripped = action.complete_cycle + 1;
    if (action.kind == GuardAction::kMute && tripped >= k0 && tripped < last) last = tripped;
    bool recorded = false;
    for (int64_t cycle : trip_cycles_) recorded |= cycle >= action.complete_cycle && cycle == last;
    if (action.kind != GuardAction::kMute && action.kind != GuardAction::kDisable && action.complete_cycle >= k0 &&
        action.complete_cycle <= last && !recorded &&
        (action.limits.peak_limit != 0x7FFFFFFFu || action.limits.power_limit != 0x7FFFFFFFu)) {
      known = false;
    }
  }
  return last;
}

// the stored observation, its statistics and the alignment, replayed from what the bench drove
bool Adapt::check_observation(const AlignReport& report, const std::vector<hmp::Iq>& reference,
                              const std::vector<hmp::Iq>& observation, int number) {
  const hmp::Params& params = context_.params;
  const Bench& bench = context_.bench;
  uint64_t pair = report.capture_ts / 2;
  int64_t half = params.capture_len / 2;
  uint32_t obs_delay = context_.firmware.read(HMP_OBS_DELAY) & 0xFFEu;
  int64_t delay = obs_delay / 2;
  if (!checks().expect(report.capture_ts % 2 == 0 && pair < bench.act.beats(), "capture",
                       format("iteration %d: CAPTURE_TS %u names no pair of the predistorter output", number,
                              report.capture_ts))) {
    return false;
  }
  int64_t k0 = bench.act.beat_cycle[pair];
  int64_t last = k0 + delay + half - 1;
  if (!checks().expect(last < static_cast<int64_t>(obs_data_.size()), "capture",
                       format("iteration %d: capture from cycle %lld runs past the recorded port", number,
                              static_cast<long long>(k0)))) {
    return false;
  }

  // DC estimate at k0, with every earlier capture frozen
  // OBS_CTRL in force in a cycle: the last write completed before it, else the reset value
  const auto& writes = context_.firmware.obs_ctrl_writes;
  auto control_at = [&writes](int64_t cycle) {
    uint32_t value = 0x110u;
    for (const auto& [completed, data] : writes) {
      if (completed < cycle) value = data;
    }
    return value;
  };
  auto pair_at = [this](int64_t cycle) {
    hmp::ObsPair value;
    value.valid = obs_valid_[static_cast<size_t>(cycle)];
    uint64_t data = obs_data_[static_cast<size_t>(cycle)];
    for (int lane = 0; lane < 2; lane++) {
      value.sample[lane].i = sign_extend(static_cast<uint32_t>(data >> (28 * lane)), 14);
      value.sample[lane].q = sign_extend(static_cast<uint32_t>(data >> (28 * lane + 14)), 14);
    }
    return value;
  };
  // every earlier capture froze the estimate up to its last running cycle
  std::vector<std::pair<int64_t, int64_t>> windows;
  for (uint32_t stamp : capture_ts_seen_) {
    if (stamp >= report.capture_ts || stamp / 2 >= bench.act.beats()) continue;
    int64_t start = bench.act.beat_cycle[stamp / 2];
    bool known = true;
    int64_t end = capture_last_cycle(start, start + delay + half - 1, known);
    if (!checks().expect(known, "capture",
                         format("iteration %d: the capture from cycle %lld ended at a guard trip or mute, whose "
                                "TRIPPED cycle the harness does not place, so the DC replay cannot run",
                                number, static_cast<long long>(start)))) {
      return false;
    }
    windows.push_back({start, end});
  }
  for (; dc_cycle_ < k0; dc_cycle_++) {
    bool running = false;
    for (const auto& [from, to] : windows) running |= dc_cycle_ >= from && dc_cycle_ <= to;
    uint32_t control = control_at(dc_cycle_);
    dc_.step(pair_at(dc_cycle_), running, (control & HMP_OBS_DC_ENABLE) != 0, static_cast<int>(control & 0x1Fu));
  }

  std::vector<hmp::Iq> raw;
  bool all_valid = true;
  for (int64_t cycle = k0 + delay; cycle <= last; cycle++) {
    hmp::ObsPair value = pair_at(cycle);
    all_valid &= value.valid;
    raw.push_back(value.sample[0]);
    raw.push_back(value.sample[1]);
  }
  checks().expect(all_valid, "capture",
                  format("iteration %d: the capture from cycle %lld completed although obs_valid was low in it", number,
                         static_cast<long long>(k0)));
  hmp::ObsCapture stored = hmp::store_capture(raw, dc_, params.capture_len);
  bool ok = checks().expect(stored.saturated == report.capture_sat && stored.power == report.capture_power &&
                                stored.peak == report.capture_peak,
                            "capture",
                            format("iteration %d: capture from cycle %lld (OBS_DELAY %u, DC estimate %lld %lld): "
                                   "expected CAPTURE_SAT %u, CAPTURE_POWER %u, CAPTURE_PEAK %u, seen %u, %u, %u",
                                   number, static_cast<long long>(k0), obs_delay, static_cast<long long>(dc_.i()),
                                   static_cast<long long>(dc_.q()), stored.saturated, stored.power, stored.peak,
                                   report.capture_sat, report.capture_power, report.capture_peak));

  // frozen dc estimate against the bench offset
  const std::complex<double> offset = path_->stream.config().dc_offset;
  const std::complex<double> estimate(dc_.i() / 65536.0, dc_.q() / 65536.0);
  const double miss = std::abs(estimate - offset);
  checks().note(format("iteration %d: DC estimate at the capture %.2f%+.2fj LSB, observation DC offset %.1f%+.1fj, "
                       "%.1f LSB apart, %.1f dB under the capture rms",
                       number, estimate.real(), estimate.imag(), offset.real(), offset.imag(), miss,
                       10.0 * std::log10(std::max<double>(stored.power, 1.0) / std::max(miss * miss, 1e-12))));

  hmp::AlignResult aligned = hmp::align_capture(reference, stored.stored);
  ok &= checks().expect(!aligned.range_reject, "align",
                        format("iteration %d: the alignment of this capture rejects with ALIGN_RANGE (lag %d), yet the "
                               "iteration was accepted",
                               number, aligned.delay));
  ok &= checks().expect(aligned.delay == report.integer && aligned.delta == report.fraction &&
                            aligned.gain == report.gain && aligned.n_first == report.n_first &&
                            aligned.n_last == report.n_last,
                        "align",
                        format("iteration %d: expected ALIGN_DELAY %d and %d, ALIGN_GAIN %s, ALIGN_RANGE %d to %d, "
                               "seen %d and %d, %s, %d to %d",
                               number, aligned.delay, aligned.delta, iq_text(aligned.gain).c_str(), aligned.n_first,
                               aligned.n_last, report.integer, report.fraction, iq_text(report.gain).c_str(),
                               report.n_first, report.n_last));
  uint64_t wrong = 0;
  uint64_t first_wrong = 0;
  for (size_t n = 0; n < aligned.aligned.size() && n < observation.size(); n++) {
    if (aligned.aligned[n] != observation[n] && wrong++ == 0) first_wrong = n;
  }
  ok &= checks().expect(wrong == 0, "align",
                        format("iteration %d: %llu samples of y' differ from the alignment of the replayed capture, "
                               "first y'[%llu] expected %s, seen %s",
                               number, static_cast<unsigned long long>(wrong),
                               static_cast<unsigned long long>(first_wrong),
                               wrong ? iq_text(aligned.aligned[first_wrong]).c_str() : "-",
                               wrong ? iq_text(observation[first_wrong]).c_str() : "-"));
  uint32_t prescale = hmp::prescale_of(observation, report.n_first, report.n_last);
  ok &= checks().expect(prescale == report.prescale, "prescale",
                        format("iteration %d: PRESCALE 0x%05x, the peak of y' over ALIGN_RANGE gives 0x%05x", number,
                               report.prescale, prescale));
  return ok;
}

// one iteration with every check

std::string Adapt::iteration_directory(int number) const {
  std::string directory = run_directory(context_.options) + format("/iteration%d", number);
  mkdir(directory.c_str(), 0755);
  return directory;
}

void Adapt::check_budgets(const PhaseCycles& cycles, int number, bool restarted) {
  uint32_t settle = context_.firmware.read(HMP_SETTLE) & 0xFFFFFu;
  uint32_t obs_delay = context_.firmware.read(HMP_OBS_DELAY) & 0xFFEu;
  uint32_t capture_budget = static_cast<uint32_t>(context_.params.capture_len / 2) + obs_delay / 2 + kCaptureSlack;
  struct Line {
    const char* name;
    uint32_t seen;
    uint32_t budget;
  };
  uint32_t phases = cycles.wait + cycles.capture + cycles.align + cycles.accum + cycles.solve + cycles.build;
  const Line lines[] = {
      {"wait", cycles.wait, settle + kCaptureSlack},
      {"capture", cycles.capture, capture_budget},
      {"alignment", cycles.align, kBudgetAlign},
      {"accumulation", cycles.accum, kBudgetAccum},
      {"solve", cycles.solve, kBudgetSolve},
      {"build", cycles.build, kBudgetBuild},
      {"sequencing", cycles.iteration > phases ? cycles.iteration - phases : 0, kBudgetSequencing},
      {"iteration", cycles.iteration, kBudgetIteration},
  };
  for (const Line& line : lines) {
    // CYCLES_ITER also counts the waits and captures that were discarded, which the phase registers do not hold
    if (restarted && std::string(line.name) == "sequencing") continue;
    checks().expect(line.seen <= line.budget, "budget",
                    format("iteration %d: %s took %u cycles, budget %u", number, line.name, line.seen, line.budget));
  }
  checks().expect(cycles.iteration >= phases, "budget",
                  format("iteration %d: CYCLES_ITER %u is less than the sum of its phases %u", number,
                         cycles.iteration, phases));
  checks().expect(cycles.capture >= static_cast<uint32_t>(context_.params.capture_len / 2), "budget",
                  format("iteration %d: CYCLES_CAPTURE %u is shorter than a capture of %d samples", number,
                         cycles.capture, context_.params.capture_len));
}

bool Adapt::check_readback(const CoefVector& before, uint32_t mu, int number, bool accepted_run) {
  const hmp::Params& params = context_.params;
  Firmware& firmware = context_.firmware;
  if (iterations_.empty()) iterations_.emplace_back();
  Iteration& record = iterations_.back();
  record.cycles = cycles();
  record.align = align();
  const AlignReport& report = record.align;
  std::vector<hmp::Iq> reference = read_capture(false);
  std::vector<hmp::Iq> observation = read_capture(true);
  captures_.push_back({report.capture_ts, reference});
  CoefVector c_cur = read_coef(HMP_VEC_CUR);
  CoefVector c_new = read_coef(HMP_VEC_NEW);
  CoefVector c_ls = read_coef(HMP_VEC_LS);
  uint32_t solve = firmware.read(HMP_SOLVE_CTRL);

  // files for check_coef.py
  std::string directory = iteration_directory(number);
  std::string json = format("{\"mem_depth\": %d, \"lambda\": %u, \"n_first\": %d, \"n_last\": %d, \"prescale\": %u, "
                            "\"mu\": %u,\n",
                            params.mem_depth, solve & 0x1Fu, report.n_first, report.n_last,
                            report.prescale, mu);
  json += " \"c_cur\": " + vector_text(c_cur) + ",\n \"c_new\": " + vector_text(c_new) + ",\n \"c_ls\": " +
          vector_text(c_ls) + (before.empty() ? std::string() : ",\n \"c_prior\": " + vector_text(before)) + "}\n";
  write_coef_inputs(directory, reference, observation, json);

  std::map<std::string, double> values;
  std::string output;
  int status = run_script("dv/scripts/check_coef.py", directory, values, output);
  bool complete = values.count("coef_error_db") != 0;
  record.coef_checked = complete;
  record.coef_error_db = complete ? values["coef_error_db"] : NAN;
  bool coef_ok = checks().expect(status == 0 && complete, "coef",
                                 format("iteration %d: check_coef.py exited with %d: %s", number, status,
                                        output.c_str()));

  // the damped update, exact
  bool update_ok = true;
  if (!before.empty()) {
    CoefVector wanted = damped(before, c_ls, mu);
    update_ok = checks().expect(!wanted.empty(), "c_new",
                                format("iteration %d was accepted, but the exact update of the c_cur and c_ls read "
                                       "back with MU %u leaves the coefficient format, which rejects with COEF_RANGE",
                                       number, mu));
    for (size_t index = 0; index < wanted.size(); index++) {
      update_ok &= checks().expect(c_new[index] == wanted[index], "c_new",
                                   format("iteration %d coefficient %zu: stimulus c_cur (%d,%d), c_ls (%d,%d), MU %u, "
                                          "expected c_new (%d,%d), seen (%d,%d)",
                                          number, index, before[index].i, before[index].q, c_ls[index].i,
                                          c_ls[index].q, mu, wanted[index].i, wanted[index].q, c_new[index].i,
                                          c_new[index].q));
    }
  }
  bool accepted = true;
  bool lut_ok = true;
  if (accepted_run) {
    for (size_t index = 0; index < c_cur.size(); index++) accepted &= c_cur[index] == c_new[index];
    checks().expect(accepted, "c_cur", format("iteration %d was accepted, but c_cur differs from c_new", number));
    lut_ok = check_lut(c_cur, peak_of(observation, report.n_first, report.n_last));
  }

  // alignment against the delay the bench put in
  uint32_t obs_delay = firmware.read(HMP_OBS_DELAY) & 0xFFEu;
  double expected_lag = loop_delay() - obs_delay;
  double measured_lag = report.integer + report.fraction / 32768.0;
  checks().expect(std::fabs(measured_lag - expected_lag) <= 2.5, "align",
                  format("iteration %d: ALIGN_DELAY %.3f samples, the bench delays the observation by %.3f beyond "
                         "OBS_DELAY %u",
                         number, measured_lag, expected_lag, obs_delay));
  // the gain undoes the observation gain and G_out, against the filtered observation with one more fractional bit
  std::complex<double> gain(report.gain.i / 4096.0, report.gain.q / 4096.0);
  double gain_out = context_.firmware.gain_out / static_cast<double>(hmp::kUnityGain);
  std::complex<double> inverse = 0.5 / (path_->stream.config().gain * gain_out);
  checks().expect(std::abs(gain - inverse) <= 0.15 * std::abs(inverse), "align",
                  format("iteration %d: ALIGN_GAIN %.4f%+.4fj, the observation path needs about %.4f%+.4fj", number,
                         gain.real(), gain.imag(), inverse.real(), inverse.imag()));
  int span = report.n_last - report.n_first + 1;
  int least = params.capture_len - static_cast<int>(std::ceil(std::fabs(expected_lag))) - 16;
  checks().expect(span >= least && span <= params.capture_len, "align",
                  format("iteration %d: ALIGN_RANGE %d to %d holds %d samples, expected %d to %d", number,
                         report.n_first, report.n_last, span, least, params.capture_len));
  double residual = 0.0;
  double power = 0.0;
  for (int n = report.n_first; n <= report.n_last && n < params.capture_len; n++) {
    double di = observation[n].i - reference[n].i;
    double dq = observation[n].q - reference[n].q;
    residual += di * di + dq * dq;
    power += static_cast<double>(reference[n].i) * reference[n].i + static_cast<double>(reference[n].q) * reference[n].q;
  }
  // a restart can fall between two polls of CAPTURE_TS, so RESTART_COUNT decides as well
  bool restarted = report.restarts != restarts_reported_;
  restarts_reported_ = report.restarts;
  for (uint32_t stamp : capture_ts_seen_) {
    uint64_t pair = stamp / 2;
    restarted |= stamp < report.capture_ts && pair < context_.bench.act.beats() &&
                 context_.bench.act.beat_cycle[pair] >= run_start_cycle_;
  }
  check_budgets(record.cycles, number, restarted);
  bool observation_ok = check_observation(report, reference, observation, number);

  if (values.count("pivot_ratio")) {
    checks().note(format("iteration %d: smallest loaded pivot %.3g times its loading term in double precision",
                         number, values["pivot_ratio"]));
  }
  checks().note(format("iteration %d: coefficient error %.2f dB, ALIGN_DELAY %.3f (bench %.3f), ALIGN_GAIN "
                       "%.4f%+.4fj, rows %d to %d, R %lld, PRESCALE 0x%05x, y' against v %.1f dB, CAPTURE_TS %u, "
                       "capture power %u peak %u sat %u, restarts %u",
                       number, record.coef_error_db, measured_lag, expected_lag,
                       report.gain.i / 4096.0, report.gain.q / 4096.0, report.n_first, report.n_last,
                       static_cast<long long>(peak_of(observation, report.n_first, report.n_last)), report.prescale,
                       10.0 * std::log10(std::max(residual, 1e-9) / std::max(power, 1e-9)), report.capture_ts,
                       report.capture_power, report.capture_peak, report.capture_sat, report.restarts));
  const PhaseCycles& cycles = record.cycles;
  last_cycles_text = format("%u (wait %u, capture %u, alignment %u, accumulation %u, solve %u, build %u)",
                            cycles.iteration, cycles.wait, cycles.capture, cycles.align, cycles.accum, cycles.solve,
                            cycles.build);
  checks().note(format("iteration %d cycles: %s", number, last_cycles_text.c_str()));
  return coef_ok && update_ok && accepted && lut_ok && observation_ok;
}

// COEF_RANGE of the last iteration from the captures, c_cur and MU
int Adapt::predict_coef_range(int number, bool rejected) {
  Firmware& firmware = context_.firmware;
  const hmp::Params& params = context_.params;
  AlignReport report = align();
  uint32_t mu = firmware.read(HMP_DPD_CTRL) >> 16;
  uint32_t lambda = firmware.read(HMP_SOLVE_CTRL) & 0x1Fu;
  std::vector<hmp::Iq> reference = read_capture(false);
  std::vector<hmp::Iq> observation = read_capture(true);
  CoefVector c_cur = read_coef(HMP_VEC_CUR);
  CoefVector c_ls = read_coef(HMP_VEC_LS);

  std::string directory = iteration_directory(number);
  std::string json = format("{\"mem_depth\": %d, \"lambda\": %u, \"n_first\": %d, \"n_last\": %d, \"mu\": %u, "
                            "\"rejected\": %s,\n \"c_prior\": %s,\n \"c_ls\": %s}\n",
                            params.mem_depth, lambda, report.n_first, report.n_last, mu, rejected ? "true" : "false",
                            vector_text(c_cur).c_str(), vector_text(c_ls).c_str());
  write_coef_inputs(directory, reference, observation, json);

  std::map<std::string, double> values;
  std::string output;
  int status = run_script("dv/scripts/check_coef.py", directory, values, output);
  bool complete = values.count("coef_range_expected") != 0;
  checks().expect(status == 0 && complete, "coef_range",
                  format("iteration %d: check_coef.py exited with %d: %s", number, status, output.c_str()));
  if (!complete) return -1;
  int prediction = static_cast<int>(values["coef_range_expected"]);
  checks().note(format("iteration %d: largest component of the regularized lstsq solution %.4f, COEF_RANGE %s, "
                       "MU 0x%04x",
                       number, values["c_ref_peak"],
                       prediction == 1 ? "expected" : (prediction == 0 ? "not expected" : "within the bound"), mu));
  return prediction;
}

// a build reject must be the one the specification's arithmetic gives for c_new
void Adapt::explain_reject(const RunEnd& end, int number) {
  if (end.rejected && end.reason == HMP_REJECT_COEF_RANGE) {
    predict_coef_range(number, true);
    return;
  }
  if (!end.rejected || (end.reason != HMP_REJECT_GAIN_BOUND && end.reason != HMP_REJECT_LUT_OVERFLOW)) return;
  CoefVector c_new = read_coef(HMP_VEC_NEW);
  uint32_t bound = context_.firmware.read(HMP_GAIN_BOUND) & 0x3FFFFu;
  int64_t peak = capture_peak();
  LutBuild build = horner(c_new, bound, peak);
  checks().expect(build.reason == end.reason, "lut_build",
                  format("iteration %d rejected with %s, the build of c_new by the specification at R %lld gives %s "
                         "(GAIN_BOUND 0x%05x)",
                         number, reject_name(end.reason).c_str(), static_cast<long long>(peak),
                         reject_name(build.reason).c_str(), bound));
}

bool Adapt::checked_iteration(uint32_t mu, int number, const std::function<void()>& during) {
  CoefVector before = read_coef(HMP_VEC_CUR);
  iterations_.emplace_back();
  if (!checks().expect(start_adapt(1, mu), "adapt", format("iteration %d: DPD_CTRL.ADAPT got PSLVERR", number))) {
    return false;
  }
  if (during) during();
  RunEnd end = wait_end(4 * static_cast<int64_t>(kBudgetIteration));
  iterations_.back().end = end;
  explain_reject(end, number);
  if (!checks().expect(end.done && end.iterations == 1 && end.swaps == 1, "adapt",
                       format("iteration %d: run of ITER_COUNT 1 ended %s with ITERATION %d and %d swaps",
                              number, end.timeout ? "by timeout" : (end.done ? "with ADAPT_DONE" : "rejected"),
                              end.iterations, end.swaps) +
                           (end.rejected ? ", LAST_REJECT " + reject_name(end.reason) : std::string()))) {
    return false;
  }
  return check_readback(before, mu, number);
}

bool Adapt::single_run(int iterations, uint32_t mu) {
  iterations_.emplace_back();
  if (!checks().expect(start_adapt(iterations, mu), "adapt", "DPD_CTRL.ADAPT got PSLVERR")) return false;
  RunEnd end = wait_end(4 * static_cast<int64_t>(kBudgetIteration) * iterations);
  iterations_.back().end = end;
  explain_reject(end, end.iterations + 1);
  if (!checks().expect(end.done && end.iterations == iterations && end.swaps == iterations, "adapt",
                       format("run of ITER_COUNT %d ended %s with ITERATION %d and %d swaps", iterations,
                              end.timeout ? "by timeout" : (end.done ? "with ADAPT_DONE" : "rejected"),
                              end.iterations, end.swaps) +
                           (end.rejected ? ", LAST_REJECT " + reject_name(end.reason) : std::string()))) {
    return false;
  }
  return check_readback({}, mu, iterations);
}

}  // namespace sim
