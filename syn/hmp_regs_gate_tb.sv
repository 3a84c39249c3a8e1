`timescale 1ns / 10ps

module hmp_regs_gate_tb #(
    parameter int unsigned NUM_CARRIERS = 2
);

  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned GainWidth = 16;

  logic clk;
  logic rst_n;

  // control outputs
  logic pready;
  logic pslverr;
  logic irq;
  logic [NUM_CARRIERS-1:0] car_cfg_enable;
  logic car_cfg_commit_start;
  logic cfr1_cfg_enable;
  logic cfr2_cfg_enable;
  logic dpd_cfg_enable;
  logic dpd_cfg_swap_req;
  logic guard_cfg_enable;
  logic guard_cfg_mute;
  logic guard_cfg_release_mute;
  logic guard_cfg_hist_source;
  logic guard_cfg_hist_start;
  logic guard_cfg_clear_counters;
  logic lut_win_req;
  logic pulse1_win_req;
  logic pulse2_win_req;
  logic adapt_cfg_adapt_start;
  logic adapt_cfg_build_start;
  logic adapt_cfg_abort;
  logic adapt_cfg_dc_enable;
  logic adapt_cfg_guard_unity;
  logic adapt_cfg_guard_tripped;
  logic coef_win_req;
  logic cap_win_req;
  logic gram_win_req;

  // data outputs, the window write flags being read only with their request
  logic lut_win_write;
  logic pulse1_win_write;
  logic pulse2_win_write;
  logic coef_win_write;
  logic cap_win_write;
  logic gram_win_write;
  logic [31:0] prdata;
  logic [NUM_CARRIERS*PhaseWidth-1:0] car_cfg_freq;
  logic [NUM_CARRIERS*GainWidth-1:0] car_cfg_gain;
  logic [15:0] cfr1_cfg_thresh;
  logic [15:0] cfr2_cfg_thresh;
  logic [15:0] dpd_cfg_gain_out;
  logic [4:0] guard_cfg_window_log2;
  logic [30:0] guard_cfg_power_limit;
  logic [30:0] guard_cfg_peak_limit;
  logic [15:0] guard_cfg_peak_count;
  logic [14:0] guard_cfg_ramp_step;
  logic [4:0] guard_cfg_hist_shift;
  logic [23:0] guard_cfg_hist_len;
  logic [31:0] guard_cfg_sample_index;
  logic [13:0] lut_win_addr;
  logic [31:0] lut_win_wdata;
  logic [13:0] pulse1_win_addr;
  logic [31:0] pulse1_win_wdata;
  logic [13:0] pulse2_win_addr;
  logic [31:0] pulse2_win_wdata;
  logic [7:0] adapt_cfg_iter_count;
  logic [15:0] adapt_cfg_mu;
  logic [11:0] adapt_cfg_obs_delay;
  logic [19:0] adapt_cfg_settle;
  logic [7:0] adapt_cfg_restart_limit;
  logic [4:0] adapt_cfg_lambda;
  logic [2:0] adapt_cfg_pivot_log2;
  logic [17:0] adapt_cfg_gain_bound;
  logic [4:0] adapt_cfg_dc_shift;
  logic [15:0] adapt_cfg_sat_limit;
  logic [27:0] adapt_cfg_silent_limit;
  logic [13:0] coef_win_addr;
  logic [31:0] coef_win_wdata;
  logic [13:0] cap_win_addr;
  logic [31:0] cap_win_wdata;
  logic [13:0] gram_win_addr;
  logic [31:0] gram_win_wdata;

  logic [NUM_CARRIERS+25:0] control;
  logic [NUM_CARRIERS*(PhaseWidth+GainWidth)+659:0] data;

  assign control = {
    pready,
    pslverr,
    irq,
    car_cfg_enable,
    car_cfg_commit_start,
    cfr1_cfg_enable,
    cfr2_cfg_enable,
    dpd_cfg_enable,
    dpd_cfg_swap_req,
    guard_cfg_enable,
    guard_cfg_mute,
    guard_cfg_release_mute,
    guard_cfg_hist_source,
    guard_cfg_hist_start,
    guard_cfg_clear_counters,
    lut_win_req,
    pulse1_win_req,
    pulse2_win_req,
    adapt_cfg_adapt_start,
    adapt_cfg_build_start,
    adapt_cfg_abort,
    adapt_cfg_dc_enable,
    adapt_cfg_guard_unity,
    adapt_cfg_guard_tripped,
    coef_win_req,
    cap_win_req,
    gram_win_req
  };
  assign data = {
    lut_win_write,
    pulse1_win_write,
    pulse2_win_write,
    coef_win_write,
    cap_win_write,
    gram_win_write,
    prdata,
    car_cfg_freq,
    car_cfg_gain,
    cfr1_cfg_thresh,
    cfr2_cfg_thresh,
    dpd_cfg_gain_out,
    guard_cfg_window_log2,
    guard_cfg_power_limit,
    guard_cfg_peak_limit,
    guard_cfg_peak_count,
    guard_cfg_ramp_step,
    guard_cfg_hist_shift,
    guard_cfg_hist_len,
    guard_cfg_sample_index,
    lut_win_addr,
    lut_win_wdata,
    pulse1_win_addr,
    pulse1_win_wdata,
    pulse2_win_addr,
    pulse2_win_wdata,
    adapt_cfg_iter_count,
    adapt_cfg_mu,
    adapt_cfg_obs_delay,
    adapt_cfg_settle,
    adapt_cfg_restart_limit,
    adapt_cfg_lambda,
    adapt_cfg_pivot_log2,
    adapt_cfg_gain_bound,
    adapt_cfg_dc_shift,
    adapt_cfg_sat_limit,
    adapt_cfg_silent_limit,
    coef_win_addr,
    coef_win_wdata,
    cap_win_addr,
    cap_win_wdata,
    gram_win_addr,
    gram_win_wdata
  };

  hmp_unit dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(16'd0),
      .psel(1'd0),
      .penable(1'd0),
      .pwrite(1'd0),
      .pwdata(32'd0),
      .pstrb(4'd0),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .frame_strobe(1'd0),
      .\car_cfg.enable (car_cfg_enable),
      .\car_cfg.freq (car_cfg_freq),
      .\car_cfg.gain (car_cfg_gain),
      .\car_cfg.commit_start (car_cfg_commit_start),
      .\car_cfg.underflow ({NUM_CARRIERS{1'b0}}),
      .\cfr1_cfg.enable (cfr1_cfg_enable),
      .\cfr1_cfg.thresh (cfr1_cfg_thresh),
      .\cfr1_cfg.clip (1'd0),
      .\cfr1_cfg.table_error (1'd0),
      .\cfr1_cfg.table_valid (1'd0),
      .\cfr2_cfg.enable (cfr2_cfg_enable),
      .\cfr2_cfg.thresh (cfr2_cfg_thresh),
      .\cfr2_cfg.clip (1'd0),
      .\cfr2_cfg.table_error (1'd0),
      .\cfr2_cfg.table_valid (1'd0),
      .\dpd_cfg.enable (dpd_cfg_enable),
      .\dpd_cfg.swap_req (dpd_cfg_swap_req),
      .\dpd_cfg.gain_out (dpd_cfg_gain_out),
      .\dpd_cfg.swap_ack (1'd0),
      .\dpd_cfg.stale (1'd0),
      .\dpd_cfg.active_valid (1'd0),
      .\dpd_cfg.saturated (2'd0),
      .\dpd_cfg.commit_done (1'd0),
      .\dpd_cfg.swap_mark (1'd0),
      .\dpd_cfg.out_valid (1'd0),
      .\guard_cfg.enable (guard_cfg_enable),
      .\guard_cfg.mute (guard_cfg_mute),
      .\guard_cfg.release_mute (guard_cfg_release_mute),
      .\guard_cfg.window_log2 (guard_cfg_window_log2),
      .\guard_cfg.power_limit (guard_cfg_power_limit),
      .\guard_cfg.peak_limit (guard_cfg_peak_limit),
      .\guard_cfg.peak_count (guard_cfg_peak_count),
      .\guard_cfg.ramp_step (guard_cfg_ramp_step),
      .\guard_cfg.hist_source (guard_cfg_hist_source),
      .\guard_cfg.hist_start (guard_cfg_hist_start),
      .\guard_cfg.hist_shift (guard_cfg_hist_shift),
      .\guard_cfg.hist_len (guard_cfg_hist_len),
      .\guard_cfg.clear_counters (guard_cfg_clear_counters),
      .\guard_cfg.sample_index (guard_cfg_sample_index),
      .\guard_cfg.tripped (1'd0),
      .\guard_cfg.muted (1'd0),
      .\guard_cfg.ramping (1'd0),
      .\guard_cfg.unity (1'd0),
      .\guard_cfg.cause (3'd0),
      .\guard_cfg.trip (1'd0),
      .\guard_cfg.hist_done (1'd0),
      .\guard_cfg.hist_busy (1'd0),
      .\guard_cfg.hist_stamp (32'd0),
      .\guard_cfg.hist_bins (768'd0),
      .\guard_cfg.trip_count (32'd0),
      .\guard_cfg.sat_count (32'd0),
      .\guard_cfg.clip_count (64'd0),
      .\lut_win.req (lut_win_req),
      .\lut_win.write (lut_win_write),
      .\lut_win.addr (lut_win_addr),
      .\lut_win.wdata (lut_win_wdata),
      .\lut_win.ack (1'd0),
      .\lut_win.err (1'd0),
      .\lut_win.rdata (32'd0),
      .\pulse1_win.req (pulse1_win_req),
      .\pulse1_win.write (pulse1_win_write),
      .\pulse1_win.addr (pulse1_win_addr),
      .\pulse1_win.wdata (pulse1_win_wdata),
      .\pulse1_win.ack (1'd0),
      .\pulse1_win.err (1'd0),
      .\pulse1_win.rdata (32'd0),
      .\pulse2_win.req (pulse2_win_req),
      .\pulse2_win.write (pulse2_win_write),
      .\pulse2_win.addr (pulse2_win_addr),
      .\pulse2_win.wdata (pulse2_win_wdata),
      .\pulse2_win.ack (1'd0),
      .\pulse2_win.err (1'd0),
      .\pulse2_win.rdata (32'd0),
      .\adapt_cfg.adapt_start (adapt_cfg_adapt_start),
      .\adapt_cfg.build_start (adapt_cfg_build_start),
      .\adapt_cfg.abort (adapt_cfg_abort),
      .\adapt_cfg.iter_count (adapt_cfg_iter_count),
      .\adapt_cfg.mu (adapt_cfg_mu),
      .\adapt_cfg.obs_delay (adapt_cfg_obs_delay),
      .\adapt_cfg.settle (adapt_cfg_settle),
      .\adapt_cfg.restart_limit (adapt_cfg_restart_limit),
      .\adapt_cfg.lambda (adapt_cfg_lambda),
      .\adapt_cfg.pivot_log2 (adapt_cfg_pivot_log2),
      .\adapt_cfg.gain_bound (adapt_cfg_gain_bound),
      .\adapt_cfg.dc_shift (adapt_cfg_dc_shift),
      .\adapt_cfg.dc_enable (adapt_cfg_dc_enable),
      .\adapt_cfg.sat_limit (adapt_cfg_sat_limit),
      .\adapt_cfg.silent_limit (adapt_cfg_silent_limit),
      .\adapt_cfg.guard_unity (adapt_cfg_guard_unity),
      .\adapt_cfg.guard_tripped (adapt_cfg_guard_tripped),
      .\adapt_cfg.adapt_busy (1'd0),
      .\adapt_cfg.build_busy (1'd0),
      .\adapt_cfg.phase (3'd0),
      .\adapt_cfg.iteration (8'd0),
      .\adapt_cfg.adapt_done (1'd0),
      .\adapt_cfg.adapt_reject (1'd0),
      .\adapt_cfg.reason (4'd0),
      .\adapt_cfg.restart (1'd0),
      .\adapt_cfg.capture_start (1'd0),
      .\adapt_cfg.capture_power (28'd0),
      .\adapt_cfg.capture_peak (28'd0),
      .\adapt_cfg.capture_sat (16'd0),
      .\adapt_cfg.cycles (224'd0),
      .\adapt_cfg.align_delay (8'd0),
      .\adapt_cfg.align_frac (16'd0),
      .\adapt_cfg.align_gain (32'd0),
      .\adapt_cfg.n_first (12'd0),
      .\adapt_cfg.n_last (12'd0),
      .\adapt_cfg.prescale (20'd0),
      .\coef_win.req (coef_win_req),
      .\coef_win.write (coef_win_write),
      .\coef_win.addr (coef_win_addr),
      .\coef_win.wdata (coef_win_wdata),
      .\coef_win.ack (1'd0),
      .\coef_win.err (1'd0),
      .\coef_win.rdata (32'd0),
      .\cap_win.req (cap_win_req),
      .\cap_win.write (cap_win_write),
      .\cap_win.addr (cap_win_addr),
      .\cap_win.wdata (cap_win_wdata),
      .\cap_win.ack (1'd0),
      .\cap_win.err (1'd0),
      .\cap_win.rdata (32'd0),
      .\gram_win.req (gram_win_req),
      .\gram_win.write (gram_win_write),
      .\gram_win.addr (gram_win_addr),
      .\gram_win.wdata (gram_win_wdata),
      .\gram_win.ack (1'd0),
      .\gram_win.err (1'd0),
      .\gram_win.rdata (32'd0)
  );

  `include "hmp_gate_tb.svh"

endmodule
