module hmp_guard_fv (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input hmp_pkg::iq_t [hmp_pkg::LANES-1:0] in_data,
    input logic in_mark,
    input logic cfr_valid,
    input hmp_pkg::iq_t [hmp_pkg::LANES-1:0] cfr_data,
    input logic cfg_enable,
    input logic cfg_mute,
    input logic cfg_release_mute,
    input logic [4:0] cfg_window_log2,
    input logic [hmp_pkg::POWER_WIDTH-1:0] cfg_power_limit,
    input logic [hmp_pkg::POWER_WIDTH-1:0] cfg_peak_limit,
    input logic [15:0] cfg_peak_count,
    input logic [14:0] cfg_ramp_step,
    input logic cfg_hist_source,
    input logic cfg_hist_start,
    input logic [4:0] cfg_hist_shift,
    input logic [hmp_pkg::HIST_COUNT_WIDTH-1:0] cfg_hist_len,
    input logic cfg_clear_counters,
    input logic [hmp_pkg::STAMP_WIDTH-1:0] cfg_sample_index,
    input logic [hmp_pkg::CFR_STAGES-1:0] cfr_clip,
    input logic [hmp_pkg::LANES-1:0] dpd_saturated
);

  import hmp_pkg::*;

  localparam logic [14:0] UNITY = 15'(UNITY_GAIN);

  logic [2*IQ_WIDTH-1:0] dac_data;
  logic dac_valid;
  logic pa_mute;

  `include "hmp_guard_hookup.svh"

  assign in_stream.valid  = in_valid;
  assign in_stream.data   = in_data;
  assign in_stream.mark   = in_mark;
  assign cfr_stream.valid = cfr_valid;
  assign cfr_stream.data  = cfr_data;
  assign cfr_stream.mark  = 1'b0;

  // Checked from the first cycle after a reset, which the unit takes from its leaves a cycle
  // after rst_n. The leaves start free and differ only before the first clock, so a reset
  // counts only once every leaf has been low.
  logic leaves_rst_n;
  logic unit_rst_n;
  logic check;

  assign leaves_rst_n = |dut.leaf_rst_n;
  assign unit_rst_n   = dut.stream_rst_n;

  hmp_fv_reset u_reset (
      .clk  (clk),
      .rst_n(leaves_rst_n),
      .check(check)
  );

  // firmware never writes MUTE and RELEASE together, the register file refuses it
  always_comb begin
    if (check) begin
      assume (!(cfg_mute && cfg_release_mute));
    end
  end

  // The gain of the next pair, and the RELEASE writes of the last six cycles. Pairs that
  // entered the guard up to a RELEASE are still on the ramp to mute.
  localparam int unsigned DECISION_DEPTH = 6;

  logic [14:0] gain;
  logic [14:0] gain_q;
  logic [DECISION_DEPTH-1:0] released_q;

  assign gain = dut.gain_q;

  always_ff @(posedge clk) begin
    gain_q <= gain;
    if (!unit_rst_n) begin
      released_q <= '0;
    end else begin
      released_q <= {released_q[DECISION_DEPTH-2:0], cfg_release_mute && cfg.tripped};
    end
  end

  // the gain falls only on the ramp to mute, and never exceeds unity
  gain_falls_tripped :
  assert property (@(posedge clk) !check || !$past(
      check
  ) || (gain >= gain_q) || cfg.tripped || (released_q != '0));

  gain_at_most_unity :
  assert property (@(posedge clk) !check || (gain <= UNITY));

  // pa_mute only at zero gain while tripped, with zero on the DAC port, or in reset
  mute_at_zero_gain :
  assert property (@(posedge clk) !check || !pa_mute || ((gain == '0) && cfg.tripped));

  mute_silent :
  assert property (@(posedge clk) !check || !pa_mute || (dac_data == '0));

  mute_in_reset :
  assert property (@(posedge clk) unit_rst_n || pa_mute);

  // the registered status flags read as if decoded from the gain and trip state
  unity_flag :
  assert property (@(posedge clk) !check || (cfg.unity == (!cfg.tripped && (gain == UNITY))));

  ramping_flag :
  assert property (@(posedge clk) !check ||
      (cfg.ramping == (cfg.tripped ? (gain != '0) : (gain != UNITY))));

endmodule
