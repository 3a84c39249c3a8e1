module tb_regs (
    input logic clk,
    input logic rst_n,

    // apb
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    input logic frame_strobe,

    // events and status of the units
    input logic [1:0] underflow,
    input logic [1:0] cfr_clip,
    input logic [1:0] table_error,
    input logic [1:0] table_valid,
    input logic dpd_stale,
    input logic dpd_active_valid,
    input logic [1:0] dpd_saturated,
    input logic dpd_commit_done,
    input logic dpd_swap_mark,
    input logic dpd_out_valid,
    input logic guard_trip,
    input logic guard_hist_done,
    input logic guard_hist_busy,
    input logic [31:0] guard_count,

    // committed and direct values
    output logic commit_start,
    output logic [1:0] car_enable,
    output logic [63:0] car_freq,
    output logic [31:0] car_gain,
    output logic [1:0] cfr_enable,
    output logic [31:0] cfr_thresh,
    output logic [15:0] gain_out,
    output logic dpd_enable,
    output logic guard_enable,
    output logic guard_mute,
    output logic guard_release,
    output logic guard_hist_start,
    output logic guard_clear_counters,
    output logic [31:0] sample_index
);

  hmp_car_cfg_if #(
      .NUM_CARRIERS(2)
  ) car_cfg (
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
  hmp_guard_cfg_if guard_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if lut_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if pulse1_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if pulse2_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_adapt_cfg_if adapt_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if coef_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if cap_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if gram_win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // unit events and status
  assign car_cfg.underflow = underflow;
  assign cfr1_cfg.clip = cfr_clip[0];
  assign cfr2_cfg.clip = cfr_clip[1];
  assign cfr1_cfg.table_error = table_error[0];
  assign cfr2_cfg.table_error = table_error[1];
  assign cfr1_cfg.table_valid = table_valid[0];
  assign cfr2_cfg.table_valid = table_valid[1];
  assign dpd_cfg.swap_ack = dpd_cfg.swap_req;
  assign dpd_cfg.stale = dpd_stale;
  assign dpd_cfg.active_valid = dpd_active_valid;
  assign dpd_cfg.saturated = dpd_saturated;
  assign dpd_cfg.commit_done = dpd_commit_done;
  assign dpd_cfg.swap_mark = dpd_swap_mark;
  assign dpd_cfg.out_valid = dpd_out_valid;
  assign guard_cfg.tripped = 1'b0;
  assign guard_cfg.muted = 1'b0;
  assign guard_cfg.ramping = 1'b0;
  assign guard_cfg.unity = 1'b1;
  assign guard_cfg.cause = '0;
  assign guard_cfg.trip = guard_trip;
  assign guard_cfg.hist_done = guard_hist_done;
  assign guard_cfg.hist_busy = guard_hist_busy;
  assign guard_cfg.hist_stamp = guard_count;
  assign guard_cfg.hist_bins = '0;
  assign guard_cfg.trip_count = guard_count;
  assign guard_cfg.sat_count = guard_count;
  assign guard_cfg.clip_count = {guard_count, guard_count};

  // windows answer at once
  assign lut_win.ack = lut_win.req;
  assign lut_win.err = 1'b0;
  assign lut_win.rdata = '0;
  assign pulse1_win.ack = pulse1_win.req;
  assign pulse1_win.err = 1'b0;
  assign pulse1_win.rdata = '0;
  assign pulse2_win.ack = pulse2_win.req;
  assign pulse2_win.err = 1'b0;
  assign pulse2_win.rdata = '0;
  assign coef_win.ack = coef_win.req;
  assign coef_win.err = 1'b0;
  assign coef_win.rdata = '0;
  assign cap_win.ack = cap_win.req;
  assign cap_win.err = 1'b0;
  assign cap_win.rdata = '0;
  assign gram_win.ack = gram_win.req;
  assign gram_win.err = 1'b0;
  assign gram_win.rdata = '0;

  // adaptation path idle
  assign adapt_cfg.adapt_busy = 1'b0;
  assign adapt_cfg.build_busy = 1'b0;
  assign adapt_cfg.phase = hmp_pkg::PHASE_IDLE;
  assign adapt_cfg.iteration = '0;
  assign adapt_cfg.adapt_done = 1'b0;
  assign adapt_cfg.adapt_reject = 1'b0;
  assign adapt_cfg.reason = hmp_pkg::REJECT_NONE;
  assign adapt_cfg.restart = 1'b0;
  assign adapt_cfg.capture_start = 1'b0;
  assign adapt_cfg.capture_power = '0;
  assign adapt_cfg.capture_peak = '0;
  assign adapt_cfg.capture_sat = '0;
  assign adapt_cfg.cycles = '0;
  assign adapt_cfg.align_delay = '0;
  assign adapt_cfg.align_frac = '0;
  assign adapt_cfg.align_gain = '0;
  assign adapt_cfg.n_first = '0;
  assign adapt_cfg.n_last = '0;
  assign adapt_cfg.prescale = '0;

  // values presented to the units
  assign commit_start = car_cfg.commit_start;
  assign car_enable = car_cfg.enable;
  assign car_freq = car_cfg.freq;
  assign car_gain = car_cfg.gain;
  assign cfr_enable = {cfr2_cfg.enable, cfr1_cfg.enable};
  assign cfr_thresh = {cfr2_cfg.thresh, cfr1_cfg.thresh};
  assign gain_out = dpd_cfg.gain_out;
  assign dpd_enable = dpd_cfg.enable;
  assign guard_enable = guard_cfg.enable;
  assign guard_mute = guard_cfg.mute;
  assign guard_release = guard_cfg.release_mute;
  assign guard_hist_start = guard_cfg.hist_start;
  assign guard_clear_counters = guard_cfg.clear_counters;
  assign sample_index = guard_cfg.sample_index;

  hmp_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .frame_strobe(frame_strobe),
      .car_cfg(car_cfg),
      .cfr1_cfg(cfr1_cfg),
      .cfr2_cfg(cfr2_cfg),
      .dpd_cfg(dpd_cfg),
      .guard_cfg(guard_cfg),
      .lut_win(lut_win),
      .pulse1_win(pulse1_win),
      .pulse2_win(pulse2_win),
      .adapt_cfg(adapt_cfg),
      .coef_win(coef_win),
      .cap_win(cap_win),
      .gram_win(gram_win)
  );

endmodule
