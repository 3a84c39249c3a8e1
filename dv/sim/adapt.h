#ifndef HMP_SIM_ADAPT_H
#define HMP_SIM_ADAPT_H

#include <array>
#include <complex>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "firmware.h"
#include "hmp_adapt_ref.h"
#include "hmp_align_ref.h"
#include "hmp_model.h"
#include "hmp_pa.h"
#include "scenarios.h"
#include "scoreboard.h"

namespace sim {

// complex coefficient, 32-bit I and Q with 24 fractional bits
using Coef = hmp::FixedCoef;
using CoefVector = std::vector<Coef>;

// how a run or a build ended
struct RunEnd {
  bool done = false;      // ADAPT_DONE, or for a BUILD the swap without ADAPT_REJECT
  bool rejected = false;  // ADAPT_REJECT
  bool timeout = false;   // the watchdog expired first
  uint32_t reason = 0;    // DPD_STATUS.LAST_REJECT
  int iterations = 0;     // ADAPT_STATUS.ITERATION at the end
  int swaps = 0;          // swaps seen on the LUT build port during the run
  int64_t start_cycle = 0;
  int64_t end_cycle = 0;  // cycle of the read that saw the interrupt
};

// CYCLES_* registers
struct PhaseCycles {
  uint32_t wait = 0, capture = 0, align = 0, accum = 0, solve = 0, build = 0, iteration = 0;
};

// ALIGN_DELAY, ALIGN_GAIN, ALIGN_RANGE, PRESCALE and the capture registers
struct AlignReport {
  int integer = 0;      // samples
  int fraction = 0;     // 15 fractional bits
  hmp::Iq gain;         // 12 fractional bits
  int n_first = 0;
  int n_last = 0;
  uint32_t prescale = 0;
  uint32_t capture_ts = 0;
  uint32_t capture_power = 0;
  uint32_t capture_peak = 0;
  uint32_t capture_sat = 0;
  uint32_t restarts = 0;  // RESTART_COUNT
};

// outcome of the specification's LUT build for a coefficient vector
struct LutBuild {
  hmp::LutBank bank;    // entries as written, the low 14 bits where they overflow
  uint32_t reason = 0;  // HMP_REJECT_NONE, HMP_REJECT_LUT_OVERFLOW or HMP_REJECT_GAIN_BOUND
};

// one build seen on the LUT build port
struct BuildRecord {
  int64_t first_write_cycle = -1;
  uint64_t writes = 0;
  bool passed = false;          // build_pass seen
  bool stale = false;           // mark_stale seen
  int64_t swap_req_cycle = -1;
  int64_t swap_ack_cycle = -1;
  bool adaptation = false;      // built in an adaptation run, so held above the capture peak
  hmp::LutBank bank;            // mirrored shadow bank at the swap acknowledge
};

// traffic and observation setup of an adaptation scenario
struct AdaptSetup {
  int carriers = 1;                 // one 18 MHz carrier at 0 Hz, or two 9 MHz carriers at +-6 MHz
  double papr_db = 8.0;             // CFR threshold for this 0.01 % PAPR
  bool cfr = true;                  // both CFR stages enabled at that threshold, else disabled
  double occupied_hz = 0.0;         // occupied band of one carrier, 0 for 18 MHz
  int32_t gain_out = hmp::kUnityGain;
  std::string pa = "default";       // PA model at the start
  double backoff_db = 6.0;          // PA 1 dB compression above the drive rms without predistortion
  hmp::ObsConfig obs;               // observation delay (at least 16 samples), fraction, gain, DC, noise, seed
  int residual_lag = 0;             // OBS_DELAY is set this many samples short of the loop delay
  double rms_dbfs = -10.0;          // composite rms; lower levels leave most of the LUT grid to extrapolation
  int dc_shift = -1;                // OBS_CTRL.DC_SHIFT written after reset, -1 keeps the reset value
  uint32_t gain_bound = 0x8000;     // GAIN_BOUND, 14 fractional bits
  enum class Identity { kBuild, kApb, kNone };
  Identity identity = Identity::kBuild;  // identity LUT by BUILD of the reset c_new or over APB, then ENABLE
  int64_t composite_samples = 0;    // stimulus length, 0 picks one for the run
  int reset_cycles = 8;             // cycles with rst_n sampled low at the start
};

enum class ObsForce { kNone, kSaturate, kSilent };

// firmware, port drivers and checks of the adaptation path on one bench
class Adapt {
 public:
  explicit Adapt(Context& context);
  ~Adapt();

  // scenario frame
  bool start(const AdaptSetup& setup);              // reset, identity LUT, traffic, observation path, OBS_DELAY;
                                                    // false if the identity LUT did not go live
  void run(int64_t cycles);                         // traffic for a number of cycles
  Expected finish();                                // carriers off, drain, every scoreboard, capture checks
  uint32_t obs_delay() const { return obs_delay_; } // OBS_DELAY written by start
  double loop_delay() const;                        // samples from v to the observation port, from the bench

  // firmware on the register header
  bool start_adapt(int iterations, uint32_t mu);    // DPD_CTRL.ADAPT, false on PSLVERR
  bool start_build();                               // DPD_CTRL.BUILD, false on PSLVERR
  bool abort();                                     // DPD_CTRL.ABORT, false on PSLVERR
  RunEnd wait_end(int64_t watchdog_cycles);         // ADAPT_DONE or ADAPT_REJECT, records every swap
  bool wait_phase(uint32_t phase, int64_t watchdog_cycles);  // until ADAPT_STATUS.PHASE equals phase
  uint32_t phase();                                 // ADAPT_STATUS.PHASE
  int iteration();                                  // ADAPT_STATUS.ITERATION
  uint32_t last_reject();                           // DPD_STATUS.LAST_REJECT
  PhaseCycles cycles();                             // CYCLES_*
  AlignReport align();                              // ALIGN_*, PRESCALE, CAPTURE_*, RESTART_COUNT
  CoefVector read_coef(uint32_t vector);            // HMP_VEC_CUR, HMP_VEC_NEW or HMP_VEC_LS
  bool write_coef(uint32_t vector, const CoefVector& values);  // false if any word got PSLVERR
  std::vector<hmp::Iq> read_capture(bool observation);         // CAPTURE_LEN samples of a capture window
  bool busy();                                      // STATUS.ADAPT_BUSY or BUILD_BUSY
  void record_capture_stamp();                      // CAPTURE_TS now, for the DC replay of later captures
  void record_trip(int64_t cycle);                  // first TRIPPED cycle of a measured trip, for the same replay

  // tdd_tx_on
  void tdd_always(bool on);                         // held from the next cycle
  void tdd_bursts(int64_t on_cycles, int64_t off_cycles);  // periodic, starting high in the next cycle
  void tdd_fall(int64_t cycle, int64_t off_cycles); // low from cycle for off_cycles, then high again

  // observation path
  void pa_step(uint64_t sample, const std::string& name);  // PA coefficients of name from DAC sample on
  void obs_config(const hmp::ObsConfig& config);    // delay, fraction, gain, DC offset, noise from the next cycle
  void obs_force(ObsForce kind, int64_t from_cycle, int64_t to_cycle);  // saturated or near-silent observation
  void obs_gap(int64_t cycle, int64_t length);      // obs_valid low for length cycles
  void obs_random_gaps(double probability, int max_length);  // obs_valid gaps under the run's seed
  const hmp::PaModel& pa() const;                   // PA model with its schedule of steps

  // LUT mirror and the specification's arithmetic
  const hmp::LutBank& shadow() const { return shadow_; }     // shadow bank as mirrored from the build port
  const std::vector<BuildRecord>& builds() const { return builds_; }
  // entries and expected outcome, at min(i S, H) from the capture peak for a run and at i S for a BUILD (peak
  // negative)
  LutBuild horner(const CoefVector& coefficients, uint32_t gain_bound, int64_t peak = -1) const;
  // last swapped bank against the build of c_cur; a run's build needs the peak of its capture, which is
  // read from the windows when not given
  bool check_lut(const CoefVector& c_cur, int64_t peak = -1);
  int64_t capture_peak();                           // R of the aligned capture in the windows
  // c_new of the update, empty when it leaves the coefficient format (COEF_RANGE)
  static CoefVector damped(const CoefVector& cur, const CoefVector& ls, uint32_t mu);
  // COEF_RANGE of the last iteration by check_coef.py from the captures, c_cur and MU: 0 fits, 1 rejects,
  // 2 either within the coefficient bound, -1 when the script failed; with rejected set the run ended with
  // COEF_RANGE, and the check fails if the solution fits
  int predict_coef_range(int number, bool rejected);

  // one run of ITER_COUNT 1 checked in full: c_new, c_cur, LUT, coefficients against lstsq, budgets;
  // during runs right after the start write
  bool checked_iteration(uint32_t mu, int number, const std::function<void()>& during = {});
  bool single_run(int iterations, uint32_t mu);     // one run of ITER_COUNT iterations, checked at its end
  // after a run: captures and coefficients to files, check_coef.py, the replayed observation and alignment,
  // the exact update from before (if given), and for an accepted iteration c_cur and the LUT
  bool check_readback(const CoefVector& before, uint32_t mu, int number, bool accepted = true);

  // what start chose
  double drive_rms() const { return drive_rms_; }   // DAC rms without predistortion, the PA reference
  uint32_t threshold() const { return threshold_; } // CFR threshold of both stages
  const std::string& carrier_text() const { return carrier_text_; }  // --carrier options of analyze.py
  int carriers() const { return carriers_; }
  uint64_t first_composite() const { return first_composite_; }      // first composite sample of traffic
  uint64_t last_composite() const { return last_composite_; }        // composite sample at finish
  const AdaptSetup& setup() const { return setup_; }
  const std::vector<uint32_t>& capture_stamps() const { return capture_ts_seen_; }  // CAPTURE_TS of every capture

  // figures collected by checked_iteration and wait_end
  struct Iteration {
    RunEnd end;
    PhaseCycles cycles;
    AlignReport align;
    double coef_error_db = 0.0;
    bool coef_checked = false;
  };
  const std::vector<Iteration>& iterations() const { return iterations_; }

  // hooks from the bench and the tap
  void drive(int64_t cycle, bool& tdd, bool& valid, uint64_t& data);
  void dac_pair(int64_t cycle, uint64_t data);
  void lut_port(int64_t cycle, bool write, int branch, int entry, uint32_t data, bool mark_stale, bool build_pass,
                bool swap_req, bool swap_ack);

  Context& context() { return context_; }

 private:
  class ObsPath;

  struct Capture {
    uint64_t ts = 0;
    std::vector<hmp::Iq> samples;
  };

  void swap_seen(int64_t req_cycle, int64_t ack_cycle);
  void record_swap_ts();
  std::string iteration_directory(int number) const;
  void explain_reject(const RunEnd& end, int number);
  void check_budgets(const PhaseCycles& cycles, int number, bool restarted);
  bool check_observation(const AlignReport& report, const std::vector<hmp::Iq>& reference,
                         const std::vector<hmp::Iq>& observation, int number);
  int64_t capture_last_cycle(int64_t k0, int64_t nominal_last, bool& known) const;

  Context& context_;
  std::unique_ptr<ObsPath> path_;
  hmp::LutBank shadow_;
  std::vector<BuildRecord> builds_;
  std::vector<Iteration> iterations_;
  std::vector<Capture> captures_;

  // observation port as driven, per cycle since reset, and the DC estimate replayed from it
  std::vector<uint64_t> obs_data_;
  std::vector<bool> obs_valid_;
  std::vector<bool> tdd_;                  // tdd_tx_on per cycle since reset
  std::vector<int64_t> abort_cycles_;      // cycles in which a DPD_CTRL.ABORT write completed
  std::vector<int64_t> trip_cycles_;       // first TRIPPED cycle of every measured trip that was placed
  std::vector<uint32_t> capture_ts_seen_;  // every CAPTURE_TS seen while waiting for runs
  uint32_t restarts_reported_ = 0;          // RESTART_COUNT at the last iteration report
  hmp::DcEstimate dc_;
  int64_t dc_cycle_ = 0;
  bool expect_build_ = false;
  bool build_mode_ = false;
  int64_t run_start_cycle_ = 0;
  double drive_rms_ = 0.0;
  uint32_t threshold_ = 0xFFFF;
  std::string carrier_text_;
  int carriers_ = 1;
  uint64_t first_composite_ = 0;
  uint64_t last_composite_ = 0;
  bool swap_req_ = false;
  int64_t swap_req_cycle_ = -1;
  int pending_swap_ts_ = 0;
  uint32_t obs_delay_ = 0;
  AdaptSetup setup_;

  // tdd_tx_on
  enum class TddMode { kLevel, kBursts, kFall } tdd_mode_ = TddMode::kLevel;
  bool tdd_level_ = true;
  int64_t tdd_origin_ = 0;
  int64_t tdd_on_ = 0;
  int64_t tdd_off_ = 0;
};

std::string reject_text(uint32_t reason);      // name of a LAST_REJECT code
std::string adaptation_cycles_text();          // cycles of the last checked iteration, for the run summary

}  // namespace sim

#endif
