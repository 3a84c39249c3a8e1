module hmp_guard_fv (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input hmp_pkg::iq_t [hmp_pkg::LANES-1:0] in_data,
    input logic in_mark,
    input logic cfr_valid,
    input hmp_pkg::iq_t [hmp_pkg::LANES-1:0] cfr_data,
    input logic enable,
    input logic mute,
    input logic release_mute,
    input logic [4:0] window_log2,
    input logic [hmp_pkg::POWER_WIDTH-1:0] power_limit,
    input logic [hmp_pkg::POWER_WIDTH-1:0] peak_limit,
    input logic [15:0] peak_count,
    input logic [14:0] ramp_step,
    input logic hist_source,
    input logic hist_start,
    input logic [4:0] hist_shift,
    input logic [hmp_pkg::HIST_COUNT_WIDTH-1:0] hist_len,
    input logic clear_counters,
    input logic [hmp_pkg::STAMP_WIDTH-1:0] sample_index,
    input logic [hmp_pkg::CFR_STAGES-1:0] clip,
    input logic [hmp_pkg::LANES-1:0] saturated
);

  import hmp_pkg::*;

  localparam logic [14:0] UNITY = 15'(UNITY_GAIN);

  hmp_iq_if in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_iq_if cfr_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_guard_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_cfr_cfg_if cfr1_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_cfr_cfg_if cfr2_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_dpd_cfg_if dpd_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign in_if.valid = in_valid;
  assign in_if.data = in_data;
  assign in_if.mark = in_mark;
  assign cfr_if.valid = cfr_valid;
  assign cfr_if.data = cfr_data;
  assign cfr_if.mark = 1'b0;
  assign cfg.enable = enable;
  assign cfg.mute = mute;
  assign cfg.release_mute = release_mute;
  assign cfg.window_log2 = window_log2;
  assign cfg.power_limit = power_limit;
  assign cfg.peak_limit = peak_limit;
  assign cfg.peak_count = peak_count;
  assign cfg.ramp_step = ramp_step;
  assign cfg.hist_source = hist_source;
  assign cfg.hist_start = hist_start;
  assign cfg.hist_shift = hist_shift;
  assign cfg.hist_len = hist_len;
  assign cfg.clear_counters = clear_counters;
  assign cfg.sample_index = sample_index;
  assign cfr1_cfg.clip = clip[0];
  assign cfr2_cfg.clip = clip[1];
  assign dpd_cfg.saturated = saturated;

  logic [2*IQ_WIDTH-1:0] dac_data;
  logic dac_valid;
  logic pa_mute;

  hmp_guard u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .in(in_if),
      .cfr_out(cfr_if),
      .cfg(cfg),
      .cfr1_cfg(cfr1_cfg),
      .cfr2_cfg(cfr2_cfg),
      .dpd_cfg(dpd_cfg),
      .dac_data(dac_data),
      .dac_valid(dac_valid),
      .pa_mute(pa_mute)
  );

  // checked from the first cycle after a reset
  logic check;

  hmp_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .check(check)
  );

  // firmware never writes MUTE and RELEASE together, the register file refuses it
  always_comb begin
    if (check) begin
      assume (!(mute && release_mute));
    end
  end

  // The gain of the next pair, and the RELEASE writes of the last six cycles. Pairs that
  // entered the guard up to a RELEASE are still on the ramp to mute.
  localparam int unsigned DECISION_DEPTH = 6;

  logic [14:0] gain;
  logic [14:0] gain_q;
  logic [DECISION_DEPTH-1:0] released_q;

  assign gain = u_guard.gain_q;

  always_ff @(posedge clk) begin
    gain_q <= gain;
    if (!rst_n) begin
      released_q <= '0;
    end else begin
      released_q <= {released_q[DECISION_DEPTH-2:0], release_mute && cfg.tripped};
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
  assert property (@(posedge clk) rst_n || pa_mute);

endmodule
