module hmp_adapt_seq_miter (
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
    input logic [3:0] unit_done,
    input logic [3:0] unit_reject,
    input hmp_pkg::reject_e [3:0] unit_reason,
    input logic [3:0] unit_abort_ack,
    input logic build_swapped
);

  import hmp_pkg::*;

  typedef struct packed {
    logic capture_arm;
    logic [3:0] unit_start;
    logic [3:0] unit_abort;
    logic [3:0] unit_grant;
    logic adapt_busy;
    logic build_busy;
    phase_e phase;
    logic [7:0] iteration;
    logic adapt_done;
    logic adapt_reject;
    reject_e reason;
    logic restart;
    logic [6:0][31:0] cycles;
  } ports_t;

  ports_t gold;
  ports_t gate;

  hmp_adapt_seq_miter_side u_gold (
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
      .capture_active(capture_active),
      .capture_discard(capture_discard),
      .capture_end(capture_end),
      .capture_verdict(capture_verdict),
      .unit_done(unit_done),
      .unit_reject(unit_reject),
      .unit_reason(unit_reason),
      .unit_abort_ack(unit_abort_ack),
      .build_swapped(build_swapped),
      .capture_arm(gold.capture_arm),
      .unit_start(gold.unit_start),
      .unit_abort(gold.unit_abort),
      .unit_grant(gold.unit_grant),
      .adapt_busy(gold.adapt_busy),
      .build_busy(gold.build_busy),
      .phase(gold.phase),
      .iteration(gold.iteration),
      .adapt_done(gold.adapt_done),
      .adapt_reject(gold.adapt_reject),
      .reason(gold.reason),
      .restart(gold.restart),
      .cycles(gold.cycles)
  );

  hmp_adapt_seq_miter_side u_gate (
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
      .capture_active(capture_active),
      .capture_discard(capture_discard),
      .capture_end(capture_end),
      .capture_verdict(capture_verdict),
      .unit_done(unit_done),
      .unit_reject(unit_reject),
      .unit_reason(unit_reason),
      .unit_abort_ack(unit_abort_ack),
      .build_swapped(build_swapped),
      .capture_arm(gate.capture_arm),
      .unit_start(gate.unit_start),
      .unit_abort(gate.unit_abort),
      .unit_grant(gate.unit_grant),
      .adapt_busy(gate.adapt_busy),
      .build_busy(gate.build_busy),
      .phase(gate.phase),
      .iteration(gate.iteration),
      .adapt_done(gate.adapt_done),
      .adapt_reject(gate.adapt_reject),
      .reason(gate.reason),
      .restart(gate.restart),
      .cycles(gate.cycles)
  );

  // the proof starts in reset, and both copies are compared from the next cycle on
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  logic gold_idle;

  assign gold_idle = !gold.adapt_busy && !gold.build_busy;

  always_comb begin
    if (started_q) begin
      assert (gold == gate);

      // induction helpers: every register agrees, but the unit index and the late abort only
      // outside IDLE
      assert (u_gold.u_seq.state_q == u_gate.u_seq.state_q);
      assert (u_gold.u_seq.phase_q == u_gate.u_seq.phase_q);
      assert (u_gold.u_seq.build_mode_q == u_gate.u_seq.build_mode_q);
      assert (gold_idle || u_gold.u_seq.unit_q == u_gate.u_seq.unit_q);
      assert (u_gold.u_seq.start_q == u_gate.u_seq.start_q);
      assert (u_gold.u_seq.abort_q == u_gate.u_seq.abort_q);
      assert (u_gold.u_seq.grant_q == u_gate.u_seq.grant_q);
      assert (gold_idle || u_gold.u_seq.late_abort_q == u_gate.u_seq.late_abort_q);
      assert (u_gold.u_seq.reason_q == u_gate.u_seq.reason_q);
      assert (u_gold.u_seq.pending_reason_q == u_gate.u_seq.pending_reason_q);
      assert (u_gold.u_seq.iteration_q == u_gate.u_seq.iteration_q);
      assert (u_gold.u_seq.restarts_q == u_gate.u_seq.restarts_q);
      assert (u_gold.u_seq.settle_count_q == u_gate.u_seq.settle_count_q);
      assert (u_gold.u_seq.done_q == u_gate.u_seq.done_q);
      assert (u_gold.u_seq.reject_q == u_gate.u_seq.reject_q);
      assert (u_gold.u_seq.restart_q == u_gate.u_seq.restart_q);
      assert (u_gold.u_seq.guard_unity_q == u_gate.u_seq.guard_unity_q);
      assert (u_gold.u_seq.capture_begun_q == u_gate.u_seq.capture_begun_q);
      assert (u_gold.u_seq.count_write_q == u_gate.u_seq.count_write_q);
      assert (u_gold.u_seq.phase_cycles_q == u_gate.u_seq.phase_cycles_q);
      assert (u_gold.u_seq.iter_cycles_q == u_gate.u_seq.iter_cycles_q);
    end
  end

endmodule

// the two copies of the sequencer come from the unchanged and the mutated tree
config hmp_adapt_seq_miter_cfg;
  design work.hmp_adapt_seq_miter;
  default liblist work;
  instance hmp_adapt_seq_miter.u_gold.u_seq use goldlib.hmp_adapt_seq;
  instance hmp_adapt_seq_miter.u_gate.u_seq use gatelib.hmp_adapt_seq;
endconfig
