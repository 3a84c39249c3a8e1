module hmp_align_fv #(
    parameter int unsigned CAPTURE_LEN = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input hmp_pkg::phase_e cfg_phase,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] ref_rdata,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] obs_rdata,
    input logic acc_valid,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_re,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_im
);

  import hmp_pkg::*;
  import hmp_align_farrow_pkg::FARROW_TAPS;

  `include "hmp_adapt_fv_client.svh"

  `include "hmp_align_hookup.svh"

  assign phase.grant   = 1'b0;
  assign ref_ram.rdata = ref_rdata;
  assign obs_ram.rdata = obs_rdata;

  // The alignment runs a fixed schedule except at its waits: the drain of the read and array
  // pipelines at the end of every pass, and the divider in the fit and the gain. Every wait is
  // counted at its longest, QUIET_WAIT cycles for a drain and DIVIDE_WAIT for the divider.
  localparam int unsigned WORDS = CAPTURE_LEN / 2;
  localparam int unsigned LAGS_PER_PASS = 2 * MAC_LANES;
  localparam int unsigned PASSES = (2 * ALIGN_MAX_LAG + 1 + LAGS_PER_PASS - 1) / LAGS_PER_PASS;
  localparam int unsigned SEARCH_READS = WORDS - ALIGN_MAX_LAG + MAC_LANES;
  localparam int unsigned FILTER_READS = WORDS + FARROW_TAPS / 2;
  localparam int unsigned TAP_ROUND = MAC_LATENCY + 2 + FARROW_TAPS;
  localparam int unsigned FIT_WAIT = 5;
  localparam int unsigned GAIN_RE_WAIT = 4;
  localparam int unsigned GAIN_IM_WAIT = 6;
  localparam int unsigned GAIN_END = 7;
  localparam int unsigned QUIET_WAIT = RAM_READ_LATENCY + MAC_LATENCY + 3;
  localparam int unsigned DIVIDE_WAIT = 17;
  localparam int unsigned PASS_CYCLES = SEARCH_READS + QUIET_WAIT + 1 + LAGS_PER_PASS;
  localparam int unsigned FIT_FIRST = 1 + PASSES * PASS_CYCLES;
  localparam int unsigned TAPS_FIRST = FIT_FIRST + FIT_WAIT + DIVIDE_WAIT + 2;
  localparam int unsigned FILTER_FIRST = TAPS_FIRST + 3 * TAP_ROUND;
  localparam int unsigned SUMS_FIRST = FILTER_FIRST + 2 * FILTER_READS + QUIET_WAIT + 1;
  localparam int unsigned GAIN_FIRST = SUMS_FIRST + WORDS + QUIET_WAIT + 1;
  localparam int unsigned APPLY_FIRST = GAIN_FIRST + GAIN_END + 1 + 2 * DIVIDE_WAIT;
  localparam int unsigned ALIGN_CYCLES = APPLY_FIRST + 2 * WORDS + QUIET_WAIT + 1;

  // The unit leaves reset one cycle after rst_n rises, from its reset leaves, so its
  // environment and checks follow that reset. The start value keeps a first reset from
  // counting before the leaves have taken it.
  logic unit_rst_n = 1'b1;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // handshake, and the array and RAM used only while started
  hmp_phase_fv_chk #(
      .USES(3),
      .ANSWER_LIMIT(ALIGN_CYCLES)
  ) u_phase_chk (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .phase(phase),
      .idle (u_align.state == 4'd0),
      .uses ({mac.enable, ref_ram.enable, obs_ram.enable})
  );

  // induction helpers, the alignment's states: IDLE, SEARCH, SCAN, FIT, TAPS, FILTER, SUMS,
  // GAIN and APPLY
  logic [3:0] state;
  logic [31:0] step;
  logic [31:0] pass;
  logic [31:0] order;
  logic divide_wait;
  logic quiet_wait;
  logic [15:0] stall_q;
  logic [31:0] schedule;

  assign state = u_align.state;
  assign step = 32'(u_align.step);
  assign pass = 32'(u_align.pass);
  assign order = 32'(u_align.order);
  assign divide_wait = ((state == 4'd3) && (step == FIT_WAIT)) ||
      ((state == 4'd7) && ((step == GAIN_RE_WAIT) || (step == GAIN_IM_WAIT)));
  assign quiet_wait = ((state == 4'd1) && (step == SEARCH_READS)) ||
      ((state == 4'd5) && (step == 2 * FILTER_READS)) || ((state == 4'd6) && (step == WORDS)) ||
      ((state == 4'd8) && (step == 2 * WORDS));

  // cycles already spent at the present wait
  always_ff @(posedge clk) begin
    if (!unit_rst_n || !(divide_wait || quiet_wait)) begin
      stall_q <= '0;
    end else begin
      stall_q <= stall_q + 1'b1;
    end
  end

  always_comb begin
    case (state)
      4'd1: schedule = 1 + pass * PASS_CYCLES + step;
      4'd2: schedule = 1 + pass * PASS_CYCLES + SEARCH_READS + QUIET_WAIT + 1 + step;
      4'd3: schedule = FIT_FIRST + step + ((step > FIT_WAIT) ? DIVIDE_WAIT : 0);
      4'd4: schedule = TAPS_FIRST + (2 - order) * TAP_ROUND + step;
      4'd5: schedule = FILTER_FIRST + step;
      4'd6: schedule = SUMS_FIRST + step;
      4'd7:
      schedule = GAIN_FIRST + step + ((step > GAIN_RE_WAIT) ? DIVIDE_WAIT : 0) +
          ((step > GAIN_IM_WAIT) ? DIVIDE_WAIT : 0);
      4'd8: schedule = APPLY_FIRST + step;
      default: schedule = 0;
    endcase
  end

  step_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || ((state == 4'd0) ||
      ((state == 4'd1) && (step <= SEARCH_READS)) || ((state == 4'd2) && (step < LAGS_PER_PASS)) ||
      ((state == 4'd3) && (step <= FIT_WAIT + 1)) ||
      ((state == 4'd4) && (step < TAP_ROUND) && (order <= 2)) ||
      ((state == 4'd5) && (step <= 2 * FILTER_READS)) || ((state == 4'd6) && (step <= WORDS)) ||
      ((state == 4'd7) && (step <= GAIN_END)) || ((state == 4'd8) && (step <= 2 * WORDS))));

  pass_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (pass < PASSES));

  on_schedule :
  assert property (@(posedge clk) !u_phase_chk.check || (state == 4'd0) ||
      (u_phase_chk.waiting_q && (32'(u_phase_chk.answer_wait_q) <=
      schedule + ((divide_wait || quiet_wait) ? 32'(stall_q) : 0))));

  answer_when_idle :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.waiting_q ||
      (state != 4'd0) || phase.done || phase.reject || phase.abort_ack);

  stall_in_time :
  assert property (@(posedge clk) !u_phase_chk.check || !(divide_wait || quiet_wait) ||
      (32'(stall_q) <= (divide_wait ? DIVIDE_WAIT : QUIET_WAIT)));

  divider_counts_stall :
  assert property (@(posedge clk) !u_phase_chk.check || !divide_wait ||
      (u_align.u_fit.u_divider.busy ? (32'(u_align.u_fit.u_divider.count) + 32'(stall_q) == DIVIDE_WAIT) :
       (u_align.u_fit.u_divider.done && (32'(stall_q) == DIVIDE_WAIT))));

  hold_in_filter :
  assert property (@(posedge clk) !u_phase_chk.check || !u_align.hold_valid || (state == 4'd5));

  pending_in_place :
  assert property (@(posedge clk) !u_phase_chk.check || !u_align.pending ||
      (state inside {4'd5, 4'd8}));

endmodule
