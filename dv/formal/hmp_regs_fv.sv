module hmp_regs_fv #(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [hmp_pkg::APB_ADDR_WIDTH-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic frame_strobe,

    // everything the units and windows answer, free
    input logic [NUM_CARRIERS-1:0] underflow,
    input logic [1:0][2:0] cfr_events,
    input logic [7:0] dpd_events,
    input logic [hmp_pkg::LANES-1:0] dpd_saturated,
    input logic [8:0] guard_flags,
    input logic [2:0] guard_cause,
    input logic [hmp_pkg::STAMP_WIDTH-1:0] hist_stamp,
    input logic [hmp_pkg::HIST_BINS-1:0][hmp_pkg::HIST_COUNT_WIDTH-1:0] hist_bins,
    input logic [hmp_pkg::COUNT_WIDTH-1:0] trip_count,
    input logic [hmp_pkg::COUNT_WIDTH-1:0] sat_count,
    input logic [hmp_pkg::CFR_STAGES-1:0][hmp_pkg::COUNT_WIDTH-1:0] clip_count,
    input logic [7:0] adapt_flags,
    input hmp_pkg::phase_e adapt_phase,
    input hmp_pkg::reject_e adapt_reason,
    input logic [7:0] iteration,
    input logic [hmp_pkg::OBS_POWER_WIDTH-1:0] capture_power,
    input logic [hmp_pkg::OBS_POWER_WIDTH-1:0] capture_peak,
    input logic [15:0] capture_sat,
    input logic [6:0][31:0] cycles,
    input logic signed [7:0] align_delay,
    input logic signed [15:0] align_frac,
    input logic [31:0] align_gain,
    input logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_first,
    input logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_last,
    input logic [hmp_pkg::POWERS-1:0][hmp_pkg::PRESCALE_WIDTH-1:0] prescale,
    input logic [5:0][1:0] win_answer,
    input logic [5:0][31:0] win_rdata
);

  import hmp_pkg::*;

  localparam int unsigned MEM_DEPTH = 2;
  localparam int unsigned LUT_ENTRIES = 16;
  localparam int unsigned NUM_CPG = 2;
  localparam int unsigned CAPTURE_LEN = 1024;

  logic [APB_DATA_WIDTH-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  `include "hmp_regs_hookup.svh"

  assign car_cfg.underflow = underflow;
  assign {cfr1_cfg.clip, cfr1_cfg.table_error, cfr1_cfg.table_valid} = cfr_events[0];
  assign {cfr2_cfg.clip, cfr2_cfg.table_error, cfr2_cfg.table_valid} = cfr_events[1];
  assign {dpd_cfg.swap_ack, dpd_cfg.stale, dpd_cfg.active_valid, dpd_cfg.commit_done,
          dpd_cfg.swap_mark, dpd_cfg.out_valid} = dpd_events[5:0];
  assign dpd_cfg.saturated = dpd_saturated;
  assign {guard_cfg.tripped, guard_cfg.muted, guard_cfg.ramping, guard_cfg.unity, guard_cfg.trip,
          guard_cfg.hist_done, guard_cfg.hist_busy} = guard_flags[6:0];
  assign guard_cfg.cause = guard_cause;
  assign guard_cfg.hist_stamp = hist_stamp;
  assign guard_cfg.hist_bins = hist_bins;
  assign guard_cfg.trip_count = trip_count;
  assign guard_cfg.sat_count = sat_count;
  assign guard_cfg.clip_count = clip_count;
  assign {adapt_cfg.adapt_busy, adapt_cfg.build_busy, adapt_cfg.adapt_done, adapt_cfg.adapt_reject,
          adapt_cfg.restart, adapt_cfg.capture_start} = adapt_flags[5:0];
  assign adapt_cfg.phase = adapt_phase;
  assign adapt_cfg.reason = adapt_reason;
  assign adapt_cfg.iteration = iteration;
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
  assign {lut_win.ack, lut_win.err} = win_answer[0];
  assign {pulse1_win.ack, pulse1_win.err} = win_answer[1];
  assign {pulse2_win.ack, pulse2_win.err} = win_answer[2];
  assign {coef_win.ack, coef_win.err} = win_answer[3];
  assign {cap_win.ack, cap_win.err} = win_answer[4];
  assign {gram_win.ack, gram_win.err} = win_answer[5];
  assign lut_win.rdata = win_rdata[0];
  assign pulse1_win.rdata = win_rdata[1];
  assign pulse2_win.rdata = win_rdata[2];
  assign coef_win.rdata = win_rdata[3];
  assign cap_win.rdata = win_rdata[4];
  assign gram_win.rdata = win_rdata[5];

  // The request register runs on a gated clock, which the proof cuts. It is tied back to the
  // value that a register with an enable would hold, which is what the clock gate gives.
  logic [APB_ADDR_WIDTH-1:0] request_addr_q;
  logic request_write_q;
  logic [APB_DATA_WIDTH-1:0] request_wdata_q;
  logic [3:0] request_strobe_q;

  always_ff @(posedge clk) begin
    if (u_regs.u_apb.capture) begin
      request_addr_q   <= paddr;
      request_write_q  <= pwrite;
      request_wdata_q  <= pwdata;
      request_strobe_q <= pstrb;
    end
  end

  always_comb begin
    assume (u_regs.addr_q == request_addr_q);
    assume (u_regs.write_q == request_write_q);
    assume (u_regs.wdata_q == request_wdata_q);
    assume (u_regs.u_apb.strobe_q == request_strobe_q);
  end

  // Checked from the first cycle after a reset, which the unit takes from its leaves a cycle
  // after rst_n. The leaves start free and differ only before the first clock, so a reset
  // counts only once every leaf has been low.
  logic leaves_rst_n;
  logic unit_rst_n;
  logic check;

  assign leaves_rst_n = |u_regs.leaf_rst_n;
  assign unit_rst_n   = u_regs.status_rst_n;

  hmp_fv_reset u_reset (
      .clk  (clk),
      .rst_n(leaves_rst_n),
      .check(check)
  );

  // The commit as the specification gives it: armed by a CTRL.COMMIT write that completes in
  // cycle a, started by the first frame strobe rising edge in a cycle b >= a + 1, over when
  // the marked sample leaves the predistorter.
  logic armed_q;
  logic in_flight_q;
  logic frame_q;
  logic frame_edge;
  logic busy;

  assign frame_edge = frame_strobe && !frame_q;
  assign busy = armed_q || in_flight_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      armed_q <= 1'b0;
      in_flight_q <= 1'b0;
      frame_q <= 1'b0;
    end else begin
      frame_q <= frame_strobe;
      if (!busy && u_regs.u_commit.commit_write) begin
        armed_q <= 1'b1;
      end else if (armed_q && frame_edge) begin
        armed_q <= 1'b0;
        in_flight_q <= 1'b1;
      end else if (in_flight_q && dpd_cfg.commit_done) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  // the committed values reach the units only through a commit at a frame strobe edge
  commit_at_frame_edge :
  assert property (@(posedge clk) !check || !$past(
      check
  ) || (car_cfg.commit_start == $past(
      armed_q && frame_edge
  )));

  commit_states :
  assert property (@(posedge clk) !check ||
      ((u_regs.u_commit.commit_state_q == 2'd1) == armed_q) && ((u_regs.u_commit.commit_state_q == 2'd2) == in_flight_q));

  // nothing committed changes from arming until the commit is over
  committed_write_idle :
  assert property (@(posedge clk) !check || !(u_regs.reg_write && u_regs.reg_committed) || !busy);

  commit_write_idle :
  assert property (@(posedge clk) !check || !u_regs.u_commit.commit_write || !busy);

  pulse_write_idle :
  assert property (@(posedge clk) !check ||
      !((pulse1_win.req && pulse1_win.write) || (pulse2_win.req && pulse2_win.write)) || !busy);

  enables_stable :
  assert property (@(posedge clk) !check || !$past(
      check && busy
  ) || ((car_cfg.enable == $past(
      car_cfg.enable
  )) && (cfr1_cfg.enable == $past(
      cfr1_cfg.enable
  )) && (cfr2_cfg.enable == $past(
      cfr2_cfg.enable
  ))));

  // induction helper: only window accesses and LUT_SWAP wait for an answer
  held_is_window :
  assert property (@(posedge clk) !check || (u_regs.u_apb.apb_state_q != 2'd2) || !u_regs.u_apb.reg_space ||
      ((u_regs.u_apb.target_q == 3'd3) && u_regs.sel_dpd_ctrl));

endmodule
