module hmp_adapt_seq_fv (
    input logic clk,
    input logic rst_n,

    input logic adapt_start,
    input logic build_start,
    input logic abort,
    input logic [7:0] iter_count,
    input logic [hmp_pkg::SETTLE_WIDTH-1:0] settle,
    input logic [7:0] restart_limit,
    input logic guard_unity,
    input logic guard_tripped,
    input logic vec_init,
    input logic tdd_tx_on,
    input logic capture_active,
    input logic capture_discard,
    input logic capture_end,
    input hmp_pkg::reject_e capture_verdict,

    // answers of the four phase units: align, gram, solve, build
    input logic [3:0] unit_done,
    input logic [3:0] unit_reject,
    input hmp_pkg::reject_e [3:0] unit_reason,
    input logic [3:0] unit_abort_ack,
    input logic build_swapped
);

  import hmp_pkg::*;

  localparam int unsigned UNITS = 4;
  localparam int unsigned UNIT_BUILD = 3;
  localparam int unsigned ABORT_LIMIT = 64;
  localparam int unsigned REJECT_LIMIT = 72;

  logic [UNITS-1:0] unit_start;
  logic [UNITS-1:0] unit_abort;
  logic build_grant;
  logic adapt_busy;
  logic build_busy;
  phase_e phase;
  logic [7:0] iteration;
  logic adapt_done;
  logic adapt_reject;
  reject_e reason;
  logic restart;
  logic [6:0][31:0] cycles;
  logic capture_arm;

  `include "hmp_seq_phase_ifs.svh"

  assign align_phase.done = unit_done[0];
  assign align_phase.reject = unit_reject[0];
  assign align_phase.reason = unit_reason[0];
  assign align_phase.abort_ack = unit_abort_ack[0];
  assign align_phase.swapped = 1'b0;
  assign gram_phase.done = unit_done[1];
  assign gram_phase.reject = unit_reject[1];
  assign gram_phase.reason = unit_reason[1];
  assign gram_phase.abort_ack = unit_abort_ack[1];
  assign gram_phase.swapped = 1'b0;
  assign solve_phase.done = unit_done[2];
  assign solve_phase.reject = unit_reject[2];
  assign solve_phase.reason = unit_reason[2];
  assign solve_phase.abort_ack = unit_abort_ack[2];
  assign solve_phase.swapped = 1'b0;
  assign build_phase.done = unit_done[3];
  assign build_phase.reject = unit_reject[3];
  assign build_phase.reason = unit_reason[3];
  assign build_phase.abort_ack = unit_abort_ack[3];
  assign build_phase.swapped = build_swapped;

  assign unit_start = {build_phase.start, solve_phase.start, gram_phase.start, align_phase.start};
  assign unit_abort = {build_phase.abort, solve_phase.abort, gram_phase.abort, align_phase.abort};
  assign build_grant = build_phase.grant;

  hmp_adapt_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .adapt_start(adapt_start),
      .build_start(build_start),
      .abort(abort),
      .iter_count(iter_count),
      .settle(settle),
      .restart_limit(restart_limit),
      .guard_unity(guard_unity),
      .guard_tripped(guard_tripped),
      .vec_init(vec_init),
      .tdd_tx_on(tdd_tx_on),
      .capture_arm(capture_arm),
      .capture_active(capture_active),
      .capture_discard(capture_discard),
      .capture_end(capture_end),
      .capture_verdict(capture_verdict),
      .align_phase(align_phase),
      .gram_phase(gram_phase),
      .solve_phase(solve_phase),
      .build_phase(build_phase),
      .adapt_busy(adapt_busy),
      .build_busy(build_busy),
      .phase(phase),
      .iteration(iteration),
      .adapt_done(adapt_done),
      .adapt_reject(adapt_reject),
      .reason(reason),
      .restart(restart),
      .cycles(cycles)
  );

  // checked from the first cycle after a reset
  logic check;

  hmp_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .check(check)
  );

  // units with a start not yet answered, the build unit until its swap
  logic swap_open_q;
  logic [UNITS-1:0] owner_q;
  logic [UNITS-1:0] owner;
  logic [UNITS-1:0] unit_answer;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_answer
    if (unit == UNIT_BUILD) begin : g_build
      assign unit_answer[unit] = unit_reject[unit] || unit_abort_ack[unit] ||
          (build_swapped && swap_open_q);
    end else begin : g_phase
      assign unit_answer[unit] = unit_done[unit] || unit_reject[unit] || unit_abort_ack[unit];
    end
  end

  assign owner = owner_q | unit_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else begin
      owner_q <= owner & ~unit_answer;
    end
  end

  // The units answer only a start and acknowledge only an abort, as their own proofs show.
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit_rules
    always_comb begin
      if (check) begin
        assume (!(unit_done[unit] || unit_reject[unit]) || owner[unit]);
        assume (!unit_abort_ack[unit] || unit_abort[unit]);
      end
    end
  end

  always_comb begin
    if (check) begin
      assume (!build_swapped || swap_open_q);
    end
  end

  // events that must keep the iteration from its grant
  logic spoiled_q;
  logic spoiling;
  logic in_iteration;

  assign in_iteration = !(phase inside {PHASE_IDLE, PHASE_SWAP});
  assign spoiling = in_iteration && (abort || (guard_tripped && !build_busy) ||
      (phase == PHASE_ALIGN && unit_reject[0]) || (phase == PHASE_ACCUM && unit_reject[1]) ||
      (phase == PHASE_SOLVE && unit_reject[2]) || (phase == PHASE_BUILD && unit_reject[3]));

  always_ff @(posedge clk) begin
    if (!rst_n || !in_iteration) begin
      spoiled_q <= 1'b0;
    end else if (spoiling) begin
      spoiled_q <= 1'b1;
    end
  end

  logic passed_build_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_build_q <= 1'b0;
    end else begin
      passed_build_q <= (phase == PHASE_BUILD) && owner[UNIT_BUILD] && unit_done[UNIT_BUILD] &&
          !unit_reject[UNIT_BUILD] && !spoiling && !spoiled_q;
    end
  end

  // abort answers of the units, and the swap after the grant, as the units give them
  logic [UNITS-1:0][6:0] abort_wait_q;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_abort_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !unit_abort[unit] || unit_abort_ack[unit]) begin
        abort_wait_q[unit] <= '0;
      end else if (abort_wait_q[unit] != 7'h7f) begin
        abort_wait_q[unit] <= abort_wait_q[unit] + 1'b1;
      end
    end

    always_comb begin
      if (check && unit_abort[unit] && (abort_wait_q[unit] == 7'(ABORT_LIMIT - 1))) begin
        assume (unit_abort_ack[unit]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (build_swapped && swap_open_q)) begin
      swap_open_q <= 1'b0;
    end else if (build_grant) begin
      swap_open_q <= 1'b1;
    end
  end

  // an abort after the grant waits for the swap
  logic late_open_q;
  logic late_reject_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_open_q   <= 1'b0;
      late_reject_q <= 1'b0;
    end else begin
      late_open_q   <= (late_open_q || (abort && (phase == PHASE_SWAP))) && !build_swapped;
      late_reject_q <= (late_open_q || abort) && (phase == PHASE_SWAP) && build_swapped;
    end
  end

  // cycles from an abort command in a run or build, before the grant, until the reject
  logic [6:0] reject_wait_q;
  logic reject_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n || adapt_reject || adapt_done) begin
      reject_open_q <= 1'b0;
      reject_wait_q <= '0;
    end else if (reject_open_q || (abort && (adapt_busy || build_busy) && (phase != PHASE_SWAP))) begin
      reject_open_q <= 1'b1;
      reject_wait_q <= (reject_wait_q == 7'h7f) ? reject_wait_q : reject_wait_q + 1'b1;
    end
  end

  // one phase unit at a time, and only in its own phase
  start_idle_unit :
  assert property (@(posedge clk) !check || ((unit_start & owner_q) == '0));

  one_owner :
  assert property (@(posedge clk) !check || ((owner & (owner - 1'b1)) == '0));

  align_owns_in_align :
  assert property (@(posedge clk) !check || !owner[0] || (phase == PHASE_ALIGN));

  gram_owns_in_accum :
  assert property (@(posedge clk) !check || !owner[1] || (phase == PHASE_ACCUM));

  solve_owns_in_solve :
  assert property (@(posedge clk) !check || !owner[2] || (phase == PHASE_SOLVE));

  build_owns_in_build :
  assert property (@(posedge clk) !check || !owner[3] || (phase inside {PHASE_BUILD, PHASE_SWAP}));

  // the grant follows a passing build, and no reject, abort or trip of the iteration
  grant_after_pass :
  assert property (@(posedge clk) !check || (build_grant == passed_build_q));

  grant_unspoiled :
  assert property (@(posedge clk) !check || !build_grant || !spoiled_q);

  grant_pulse :
  assert property (@(posedge clk) !check || !build_grant || (phase == PHASE_SWAP));

  // an abort ends the run or build with a reject in time
  abort_rejects_in_time :
  assert property (@(posedge clk) !check || !reject_open_q || (reject_wait_q <= 7'(REJECT_LIMIT)));

  late_abort_rejects :
  assert property (@(posedge clk) !check || !late_reject_q ||
      (adapt_reject && (reason == REJECT_ABORTED)));

  // the handshake rules that the phase unit proofs assume
  logic [UNITS-1:0] abort_held_q;
  logic [UNITS-1:0] abort_acked_q;
  logic done_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_held_q  <= '0;
      abort_acked_q <= '0;
      done_seen_q   <= 1'b0;
    end else begin
      abort_held_q  <= unit_abort & ~unit_abort_ack;
      abort_acked_q <= unit_abort & unit_abort_ack;
      done_seen_q   <= unit_done[UNIT_BUILD];
    end
  end

  no_start_with_abort :
  assert property (@(posedge clk) !check || ((unit_start & unit_abort) == '0));

  abort_held :
  assert property (@(posedge clk) !check || ((abort_held_q & ~unit_abort) == '0));

  abort_drops_after_ack :
  assert property (@(posedge clk) !check || ((abort_acked_q & unit_abort) == '0));

  grant_after_done :
  assert property (@(posedge clk) !check || !build_grant ||
      (done_seen_q && owner_q[UNIT_BUILD] && !unit_abort[UNIT_BUILD]));

  no_abort_after_grant :
  assert property (@(posedge clk) !check || !unit_abort[UNIT_BUILD] || !swap_open_q);

  // induction helpers: the reject waits on the aborted unit or on the swap only
  abort_wait_tracks :
  assert property (@(posedge clk) !check || !reject_open_q || adapt_reject ||
      (u_seq.state_q == 3'd6 &&
       reject_wait_q <= abort_wait_q[u_seq.unit_q] + 7'd1));

  state_matches_phase :
  assert property (@(posedge clk) !check ||
      ((u_seq.state_q inside {3'd0, 3'd1}) && (phase == PHASE_IDLE)) ||
      ((u_seq.state_q == 3'd2) && (phase == PHASE_WAIT)) ||
      ((u_seq.state_q == 3'd3) && (phase == PHASE_CAPTURE)) ||
      ((u_seq.state_q inside {3'd4, 3'd6}) && (phase inside {PHASE_ALIGN, PHASE_ACCUM,
          PHASE_SOLVE, PHASE_BUILD}) && (3'(u_seq.unit_q) == 3'(phase) - 3'd3)) ||
      ((u_seq.state_q == 3'd5) && (phase == PHASE_SWAP)));

  abort_wait_bound :
  assert property (@(posedge clk) !check ||
      ((abort_wait_q[0] < 7'(ABORT_LIMIT)) && (abort_wait_q[1] < 7'(ABORT_LIMIT)) &&
       (abort_wait_q[2] < 7'(ABORT_LIMIT)) && (abort_wait_q[3] < 7'(ABORT_LIMIT))));

  build_mode_phases :
  assert property (@(posedge clk) !check || !build_busy ||
      (phase inside {PHASE_IDLE, PHASE_BUILD, PHASE_SWAP}));

  spoiled_ends :
  assert property (@(posedge clk) !check || !spoiled_q || (u_seq.state_q inside {3'd0, 3'd6}));

  abort_state_spoiled :
  assert property (@(posedge clk) !check || (u_seq.state_q != 3'd6) || spoiled_q);

  start_enters_unit :
  assert property (@(posedge clk) !check || (unit_start == '0) || (u_seq.state_q == 3'd4));

  reject_wait_closed :
  assert property (@(posedge clk) !check || reject_open_q || (reject_wait_q == '0));

  swap_after_build :
  assert property (@(posedge clk) !check || !(u_seq.state_q inside {3'd1, 3'd5}) ||
      (u_seq.unit_q == 2'd3));

  abort_in_abort_state :
  assert property (@(posedge clk) !check || ((unit_abort != '0) == (u_seq.state_q == 3'd6)));

  abort_to_current_unit :
  assert property (@(posedge clk) !check || (unit_abort == '0) ||
      (unit_abort == (4'd1 << u_seq.unit_q)));

  late_abort_in_swap :
  assert property (@(posedge clk) !check || !u_seq.late_abort_q || (u_seq.state_q == 3'd5));

  swap_window :
  assert property (@(posedge clk) !check ||
      ((u_seq.state_q == 3'd5) == (swap_open_q || build_grant)));

  late_abort_tracks :
  assert property (@(posedge clk) !check || (late_open_q == u_seq.late_abort_q));

  abort_wait_idle :
  assert property (@(posedge clk) !check ||
      ((abort_wait_q[0] == '0 || unit_abort[0]) && (abort_wait_q[1] == '0 || unit_abort[1]) &&
       (abort_wait_q[2] == '0 || unit_abort[2]) && (abort_wait_q[3] == '0 || unit_abort[3])));

  abort_one_unit :
  assert property (@(posedge clk) !check || ((unit_abort & (unit_abort - 1'b1)) == '0));

endmodule
