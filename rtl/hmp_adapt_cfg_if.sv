interface hmp_adapt_cfg_if (
    input logic clk,
    input logic rst_n
);

  // commands, one-clock pulses
  logic adapt_start;
  logic build_start;
  logic abort;

  // settings
  logic [7:0] iter_count;
  logic [15:0] mu;
  logic [hmp_pkg::OBS_DELAY_WIDTH-1:0] obs_delay;
  logic [hmp_pkg::SETTLE_WIDTH-1:0] settle;
  logic [7:0] restart_limit;
  logic [4:0] lambda;
  logic [2:0] pivot_log2;
  logic [hmp_pkg::GAIN_BOUND_WIDTH-1:0] gain_bound;
  logic [4:0] dc_shift;
  logic dc_enable;
  logic [15:0] sat_limit;
  logic [hmp_pkg::OBS_POWER_WIDTH-1:0] silent_limit;

  // guard state seen by the sequencer
  logic guard_unity;
  logic guard_tripped;

  // sequencer status and events
  logic adapt_busy;
  logic build_busy;
  hmp_pkg::phase_e phase;
  logic [7:0] iteration;
  logic adapt_done;
  logic adapt_reject;
  hmp_pkg::reject_e reason;
  logic restart;
  logic capture_start;
  logic [hmp_pkg::OBS_POWER_WIDTH-1:0] capture_power;
  logic [hmp_pkg::OBS_POWER_WIDTH-1:0] capture_peak;
  logic [15:0] capture_sat;
  logic [6:0][31:0] cycles;

  // alignment results
  logic signed [7:0] align_delay;
  logic signed [15:0] align_frac;
  logic [31:0] align_gain;
  logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_first;
  logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_last;

  // accumulation results and coefficient vector reset
  logic [hmp_pkg::POWERS-1:0][hmp_pkg::PRESCALE_WIDTH-1:0] prescale;
  logic [hmp_pkg::SAMPLE_WIDTH-1:0] peak;
  logic vec_init;

  modport regs(
      output adapt_start,
      output build_start,
      output abort,
      output iter_count,
      output mu,
      output obs_delay,
      output settle,
      output restart_limit,
      output lambda,
      output pivot_log2,
      output gain_bound,
      output dc_shift,
      output dc_enable,
      output sat_limit,
      output silent_limit,
      output guard_unity,
      output guard_tripped,
      input adapt_busy,
      input build_busy,
      input phase,
      input iteration,
      input adapt_done,
      input adapt_reject,
      input reason,
      input restart,
      input capture_start,
      input capture_power,
      input capture_peak,
      input capture_sat,
      input cycles,
      input align_delay,
      input align_frac,
      input align_gain,
      input n_first,
      input n_last,
      input prescale
  );

  modport obs(
      input adapt_start,
      input build_start,
      input abort,
      input iter_count,
      input obs_delay,
      input settle,
      input restart_limit,
      input dc_shift,
      input dc_enable,
      input sat_limit,
      input silent_limit,
      input guard_unity,
      input guard_tripped,
      input vec_init,
      output adapt_busy,
      output build_busy,
      output phase,
      output iteration,
      output adapt_done,
      output adapt_reject,
      output reason,
      output restart,
      output capture_start,
      output capture_power,
      output capture_peak,
      output capture_sat,
      output cycles
  );

  modport align(
      input phase,
      output align_delay,
      output align_frac,
      output align_gain,
      output n_first,
      output n_last
  );

  modport gram(
      input phase,
      input n_first,
      input n_last,
      output prescale,
      output peak,
      output vec_init
  );

  modport solver(
      input phase,
      input mu,
      input lambda,
      input pivot_log2,
      input prescale
  );

  modport lutgen(
      input phase,
      input adapt_busy,
      input gain_bound,
      input peak
  );

  modport monitor(
      input clk,
      input rst_n,
      input adapt_start,
      input build_start,
      input abort,
      input iter_count,
      input mu,
      input guard_unity,
      input guard_tripped,
      input adapt_busy,
      input build_busy,
      input phase,
      input iteration,
      input adapt_done,
      input adapt_reject,
      input reason,
      input restart,
      input capture_start
  );

endinterface
