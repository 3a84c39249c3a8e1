  // no protection attributes
  logic [2:0] pprot;
  assign pprot = 3'd0;

  `include "hmp_regs_hookup.svh"

  // sequencer status, idle unless the testbench drives it
  logic adapt_busy = 1'b0;
  logic build_busy = 1'b0;
  hmp_pkg::phase_e phase = hmp_pkg::PHASE_IDLE;
  logic [7:0] iteration = '0;
  logic adapt_done = 1'b0;
  logic adapt_reject = 1'b0;
  hmp_pkg::reject_e reason = hmp_pkg::REJECT_NONE;
  logic restart = 1'b0;
  logic capture_start = 1'b0;
  logic [hmp_pkg::OBS_POWER_WIDTH-1:0] capture_power = '0;
  logic [hmp_pkg::OBS_POWER_WIDTH-1:0] capture_peak = '0;
  logic [15:0] capture_sat = '0;
  logic [6:0][31:0] cycles = '0;
  logic signed [7:0] align_delay = '0;
  logic signed [15:0] align_frac = '0;
  logic [31:0] align_gain = '0;
  logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_first = '0;
  logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_last = '0;
  logic [hmp_pkg::POWERS-1:0][hmp_pkg::PRESCALE_WIDTH-1:0] prescale = '0;

  // transmit units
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
  assign lut_win.ack = lut_win.req;
  assign lut_win.err = 1'b0;
  assign lut_win.rdata = '0;
  assign pulse1_win.ack = pulse1_win.req;
  assign pulse1_win.err = 1'b0;
  assign pulse1_win.rdata = '0;
  assign pulse2_win.ack = pulse2_win.req;
  assign pulse2_win.err = 1'b0;
  assign pulse2_win.rdata = '0;

  // guard, never tripped or muted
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

  // sequencer
  assign adapt_cfg.adapt_busy = adapt_busy;
  assign adapt_cfg.build_busy = build_busy;
  assign adapt_cfg.phase = phase;
  assign adapt_cfg.iteration = iteration;
  assign adapt_cfg.adapt_done = adapt_done;
  assign adapt_cfg.adapt_reject = adapt_reject;
  assign adapt_cfg.reason = reason;
  assign adapt_cfg.restart = restart;
  assign adapt_cfg.capture_start = capture_start;
  assign adapt_cfg.capture_power = capture_power;
  assign adapt_cfg.capture_peak = capture_peak;
  assign adapt_cfg.capture_sat = capture_sat;
  assign adapt_cfg.cycles = cycles;
  assign adapt_cfg.align_delay = align_delay;
  assign adapt_cfg.align_frac = align_frac;
  assign adapt_cfg.align_gain = align_gain;
  assign adapt_cfg.n_first = n_first;
  assign adapt_cfg.n_last = n_last;
  assign adapt_cfg.prescale = prescale;
  assign adapt_cfg.vec_init = 1'b0;
