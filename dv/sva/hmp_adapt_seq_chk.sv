module hmp_adapt_seq_chk (
    input logic clk,
    input logic rst_n,

    // phase handshakes, align, gram, solve, build
    input logic [3:0] start,
    input logic [3:0] done,
    input logic [3:0] reject,
    input hmp_pkg::reject_e [3:0] reason,
    input logic [3:0] abort,
    input logic [3:0] abort_ack,
    input logic grant,
    input logic swapped,

    // commands and status
    input logic abort_command,
    input logic adapt_busy,
    input logic build_busy,
    input hmp_pkg::phase_e phase,
    input logic adapt_done,
    input logic adapt_reject,
    input hmp_pkg::reject_e last_reason,
    input logic guard_tripped,
    input logic guard_unity,
    input logic [6:0][31:0] cycles
);

  import hmp_pkg::*;

  localparam int unsigned UNITS = 4;
  localparam int unsigned BUILD = 3;
  localparam int unsigned ABORT_LIMIT = 64;

  logic [UNITS-1:0] running;
  logic built;
  logic granted;
  logic [UNITS-1:0][6:0] abort_wait;
  phase_e [UNITS-1:0] owner;

  assign owner[0] = PHASE_ALIGN;
  assign owner[1] = PHASE_ACCUM;
  assign owner[2] = PHASE_SOLVE;
  assign owner[3] = PHASE_BUILD;

  // a phase runs from its start until its answer, the build until the copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      built <= 1'b0;
      granted <= 1'b0;
      abort_wait <= '0;
    end else begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (start[unit]) begin
          running[unit] <= 1'b1;
        end else if (abort_ack[unit] || reject[unit]
            || (unit != BUILD && done[unit]) || (unit == BUILD && swapped)) begin
          running[unit] <= 1'b0;
        end
        abort_wait[unit] <= (abort[unit] && !abort_ack[unit]) ? abort_wait[unit] + 1'b1 : '0;
      end
      if (start[BUILD] || abort_ack[BUILD] || swapped) begin
        built <= 1'b0;
      end else if (done[BUILD]) begin
        built <= 1'b1;
      end
      if (grant) begin
        granted <= 1'b1;
      end else if (swapped || abort_ack[BUILD]) begin
        granted <= 1'b0;
      end
    end
  end

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    // one start at a time, one answer per start
    assert property (@(posedge clk) disable iff (!rst_n) start[unit] |=> !start[unit]);
    assert property (@(posedge clk) disable iff (!rst_n) start[unit] |-> !running[unit]);
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {done[unit], reject[unit], abort_ack[unit]}
    ));
    assert property (@(posedge clk) disable iff (!rst_n) (done[unit] || reject[unit]) |-> running[unit]);
    assert property (@(posedge clk) disable iff (!rst_n) reject[unit] |-> reason[unit] != REJECT_NONE);

    // abort is a level held until its acknowledge, answered within the bound
    assert property (@(posedge clk) disable iff (!rst_n) abort[unit] && !abort_ack[unit] |=> abort[unit]);
    assert property (@(posedge clk) disable iff (!rst_n) abort_ack[unit] |-> abort[unit]);
    assert property (@(posedge clk) disable iff (!rst_n) abort_ack[unit] |=> !abort[unit]);
    assert property (@(posedge clk) disable iff (!rst_n) abort_wait[unit] < 7'(ABORT_LIMIT));
    assert property (@(posedge clk) disable iff (!rst_n) !(start[unit] && abort[unit]));

    // a running unit owns its resources under its own phase
    assert property (@(posedge clk) disable iff (!rst_n)
        running[unit] |-> phase == owner[unit] || (unit == BUILD && phase == PHASE_SWAP));
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(running));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start));

  // the grant follows a passing build, and no abort comes after it
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> built && !granted && !abort[BUILD]);
  assert property (@(posedge clk) disable iff (!rst_n) grant |=> !grant);
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> !abort[BUILD]);
  assert property (@(posedge clk) disable iff (!rst_n) swapped |-> granted);

  // run outcome
  assert property (@(posedge clk) disable iff (!rst_n) !(adapt_busy && build_busy));
  assert property (@(posedge clk) disable iff (!rst_n) phase != PHASE_IDLE |-> adapt_busy || build_busy);
  assert property (@(posedge clk) disable iff (!rst_n) !(adapt_busy || build_busy) |-> phase == PHASE_IDLE);
  assert property (@(posedge clk) disable iff (!rst_n) !(adapt_done && adapt_reject));
  assert property (@(posedge clk) disable iff (!rst_n) adapt_reject |-> last_reason != REJECT_NONE);
  assert property (@(posedge clk) disable iff (!rst_n) (adapt_done || adapt_reject) |-> phase == PHASE_IDLE);
  assert property (@(posedge clk) disable iff (!rst_n) adapt_reject |-> running == '0 && |abort == 1'b0);
  assert property (@(posedge clk) disable iff (!rst_n) abort_command && phase == PHASE_IDLE |=> phase == PHASE_IDLE);

  // no grant in an iteration that saw an abort, a guard trip or a unit reject
  logic in_iteration;
  logic spoiled;
  logic late_abort;
  logic reject_open;
  logic [6:0] reject_wait;

  assign in_iteration = !(phase inside {PHASE_IDLE, PHASE_SWAP});

  always_ff @(posedge clk) begin
    if (!rst_n || !in_iteration) begin
      spoiled <= 1'b0;
    end else if (abort_command || (guard_tripped && !build_busy) ||
        (phase == PHASE_ALIGN && reject[0]) || (phase == PHASE_ACCUM && reject[1]) ||
        (phase == PHASE_SOLVE && reject[2]) || (phase == PHASE_BUILD && reject[BUILD])) begin
      spoiled <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !spoiled);

  // an abort before the grant rejects within the phase bound and the handshake
  always_ff @(posedge clk) begin
    if (!rst_n || adapt_reject || adapt_done) begin
      reject_open <= 1'b0;
      reject_wait <= '0;
    end else if (reject_open || (abort_command && (adapt_busy || build_busy) && phase != PHASE_SWAP))
    begin
      reject_open <= 1'b1;
      reject_wait <= reject_wait + 7'(reject_wait != 7'h7f);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reject_wait <= 7'(ABORT_LIMIT + 8));

  // an abort after the grant rejects in the cycle after the swap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_abort <= 1'b0;
    end else begin
      late_abort <= (late_abort || (abort_command && phase == PHASE_SWAP)) && !swapped;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (late_abort || abort_command) && phase == PHASE_SWAP && swapped
      |=> adapt_reject && last_reason == REJECT_ABORTED);

  // A phase count is written in the cycle after its phase ends, the iteration count in the
  // cycle after its swap. The counts are cleared at the first edge of a reset, so the copy
  // takes their reset value there.
  logic [2:0] count_slot;
  logic [2:0] count_slot_q;
  logic [2:0] count_slot_qq;
  logic [2:0] ended_slot;
  logic swapped_q;
  logic swapped_qq;
  logic [6:0][31:0] cycles_q;
  logic [6:0] count_written;

  always_comb begin
    unique case (phase)
      PHASE_WAIT: count_slot = 3'd0;
      PHASE_CAPTURE: count_slot = 3'd1;
      PHASE_ALIGN: count_slot = 3'd2;
      PHASE_ACCUM: count_slot = 3'd3;
      PHASE_SOLVE: count_slot = 3'd4;
      PHASE_BUILD, PHASE_SWAP: count_slot = 3'd5;
      default: count_slot = 3'd7;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_slot_q <= 3'd7;
      count_slot_qq <= 3'd7;
      swapped_q <= 1'b0;
      swapped_qq <= 1'b0;
      cycles_q <= '0;
    end else begin
      count_slot_q <= count_slot;
      count_slot_qq <= count_slot_q;
      swapped_q <= swapped;
      swapped_qq <= swapped_q;
      cycles_q <= cycles;
    end
  end

  assign ended_slot = (count_slot_q != count_slot_qq) ? count_slot_qq : 3'd7;

  for (genvar slot = 0; slot < 7; slot++) begin : g_written
    assign count_written[slot] = cycles[slot] != cycles_q[slot];
  end

  for (genvar slot = 0; slot < 6; slot++) begin : g_count
    assert property (@(posedge clk) disable iff (!rst_n) count_written[slot] |-> ended_slot == 3'(slot));
  end

  assert property (@(posedge clk) disable iff (!rst_n) count_written[6] |-> swapped_qq);

  // the wait takes the guard's unity status a cycle late
  phase_e previous_phase;
  logic [1:0] unity_history;

  always_ff @(posedge clk) begin
    previous_phase <= phase;
    unity_history  <= {unity_history[0], guard_unity};
  end

  capture_after_unity :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phase == PHASE_CAPTURE) && (previous_phase == PHASE_WAIT) |-> unity_history[1]);

endmodule

bind hmp_adapt_seq hmp_adapt_seq_chk u_adapt_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start({build_phase.start, solve_phase.start, gram_phase.start, align_phase.start}),
    .done({build_phase.done, solve_phase.done, gram_phase.done, align_phase.done}),
    .reject({build_phase.reject, solve_phase.reject, gram_phase.reject, align_phase.reject}),
    .reason(unit_reason),
    .abort({build_phase.abort, solve_phase.abort, gram_phase.abort, align_phase.abort}),
    .abort_ack(unit_abort_ack),
    .grant(build_phase.grant),
    .swapped(build_phase.swapped),
    .abort_command(abort),
    .adapt_busy(adapt_busy),
    .build_busy(build_busy),
    .phase(phase),
    .adapt_done(adapt_done),
    .adapt_reject(adapt_reject),
    .last_reason(reason),
    .guard_tripped(guard_tripped),
    .guard_unity(guard_unity),
    .cycles(cycles)
);
