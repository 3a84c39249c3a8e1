module hmp_adapt_seq (
    input logic clk,
    input logic rst_n,

    // commands and settings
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

    // capture engine
    output logic capture_arm,
    input logic capture_active,
    input logic capture_discard,
    input logic capture_end,
    input hmp_pkg::reject_e capture_verdict,

    // phase units
    hmp_phase_if.sequencer align_phase,
    hmp_phase_if.sequencer gram_phase,
    hmp_phase_if.sequencer solve_phase,
    hmp_phase_if.sequencer build_phase,

    // status and events
    output logic adapt_busy,
    output logic build_busy,
    output hmp_pkg::phase_e phase,
    output hmp_pkg::phase_e next_phase,
    output logic [7:0] iteration,
    output logic adapt_done,
    output logic adapt_reject,
    output hmp_pkg::reject_e reason,
    output logic restart,
    output logic [6:0][31:0] cycles
);

  import hmp_pkg::*;

  localparam int unsigned UNITS = 4;
  localparam int unsigned UNIT_ALIGN = 0;
  localparam int unsigned UNIT_GRAM = 1;
  localparam int unsigned UNIT_SOLVE = 2;
  localparam int unsigned UNIT_BUILD = 3;
  localparam int unsigned SLOT_WAIT = 0;
  localparam int unsigned SLOT_CAPTURE = 1;
  localparam int unsigned SLOT_ALIGN = 2;
  localparam int unsigned SLOT_ACCUM = 3;
  localparam int unsigned SLOT_SOLVE = 4;
  localparam int unsigned SLOT_BUILD = 5;
  localparam int unsigned SLOT_ITER = 6;
  localparam int unsigned COUNT_SLOTS = 7;
  localparam int unsigned CYCLE_WIDTH = 32;
  localparam logic [CYCLE_WIDTH-1:0] CYCLE_MAX = '1;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_INIT,
    SEQ_WAIT,
    SEQ_CAPTURE,
    SEQ_UNIT,
    SEQ_SWAP,
    SEQ_ABORT
  } seq_state_e;

  seq_state_e state_q;
  seq_state_e state_next;
  phase_e phase_q;
  phase_e phase_next;
  logic build_mode_q;
  logic [1:0] unit_q;
  logic [1:0] unit_next;
  logic [UNITS-1:0] start_q;
  logic [UNITS-1:0] start_next;
  logic [UNITS-1:0] abort_q;
  logic [UNITS-1:0] abort_next;
  logic grant_q;
  logic grant_next;
  logic late_abort_q;
  logic late_abort_next;
  reject_e reason_q;
  reject_e reason_next;
  reject_e pending_reason_q;
  reject_e pending_reason_next;
  logic [7:0] iteration_q;
  logic [7:0] iteration_next;
  logic [7:0] restarts_q;
  logic [7:0] restarts_next;
  logic [SETTLE_WIDTH-1:0] settle_count_q;
  logic [SETTLE_WIDTH-1:0] settle_count_next;
  logic done_q;
  logic done_next;
  logic reject_q;
  logic reject_next;
  logic restart_q;
  logic restart_next;
  logic accepted;
  logic guard_unity_q;
  logic capture_begun_q;

  // unit answers
  logic [UNITS-1:0] unit_done;
  logic [UNITS-1:0] unit_reject;
  logic [UNITS-1:0] unit_abort_ack;
  reject_e [UNITS-1:0] unit_reason;
  logic current_done;
  logic current_reject;
  logic current_abort_ack;
  reject_e current_reason;
  logic ready;

  // cycle counts
  logic [CYCLE_WIDTH-1:0] phase_cycles_q;
  logic [CYCLE_WIDTH-1:0] iter_cycles_q;
  logic [CYCLE_WIDTH-1:0] phase_total;
  logic [CYCLE_WIDTH-1:0] iter_total;
  logic [COUNT_SLOTS-1:0][CYCLE_WIDTH-1:0] counts;
  logic phase_closes;
  logic [2:0] slot;
  logic [COUNT_SLOTS-1:0] count_write_q;
  logic phase_closed;

  assign unit_done = {build_phase.done, solve_phase.done, gram_phase.done, align_phase.done};
  assign unit_reject = {
    build_phase.reject, solve_phase.reject, gram_phase.reject, align_phase.reject
  };
  assign unit_abort_ack = {
    build_phase.abort_ack, solve_phase.abort_ack, gram_phase.abort_ack, align_phase.abort_ack
  };
  assign unit_reason[UNIT_ALIGN] = align_phase.reason;
  assign unit_reason[UNIT_GRAM] = gram_phase.reason;
  assign unit_reason[UNIT_SOLVE] = solve_phase.reason;
  assign unit_reason[UNIT_BUILD] = build_phase.reason;
  assign current_done = unit_done[unit_q];
  assign current_reject = unit_reject[unit_q];
  assign current_abort_ack = unit_abort_ack[unit_q];
  assign current_reason = unit_reason[unit_q];

  // The guard's unity status is registered before it meets the settle counter, because it
  // is a compare on the guard gain at the far end of the chip. The wait sees it a cycle late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_unity_q <= 1'b0;
    end else begin
      guard_unity_q <= guard_unity;
    end
  end

  // The capture engine lowers its running flag in the drain cycles after the last pair, so the
  // sequencer keeps its own record that the capture has taken its first pair.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_begun_q <= 1'b0;
    end else begin
      capture_begun_q <= (state_q == SEQ_CAPTURE) && (capture_active || capture_begun_q);
    end
  end

  // conditions that the wait and the settle time need
  assign ready = tdd_tx_on && guard_unity_q && !guard_tripped && !vec_init;

  always_comb begin
    state_next = state_q;
    phase_next = phase_q;
    unit_next = unit_q;
    start_next = '0;
    abort_next = abort_q;
    grant_next = 1'b0;
    late_abort_next = late_abort_q;
    reason_next = reason_q;
    pending_reason_next = pending_reason_q;
    iteration_next = iteration_q;
    restarts_next = restarts_q;
    settle_count_next = settle_count_q;
    done_next = 1'b0;
    reject_next = 1'b0;
    restart_next = 1'b0;
    accepted = 1'b0;

    unique case (state_q)
      SEQ_IDLE: begin
        if (adapt_start || build_start) begin
          reason_next = REJECT_NONE;
          iteration_next = adapt_start ? '0 : iteration_q;
          restarts_next = '0;
          settle_count_next = '0;
          late_abort_next = 1'b0;
          unit_next = 2'(UNIT_BUILD);
          if (vec_init) begin
            state_next = SEQ_INIT;
          end else if (adapt_start) begin
            state_next = SEQ_WAIT;
            phase_next = PHASE_WAIT;
          end else begin
            state_next = SEQ_UNIT;
            phase_next = PHASE_BUILD;
            start_next[UNIT_BUILD] = 1'b1;
          end
        end
      end

      // the gram unit sets the coefficient vectors only while the phase is idle
      SEQ_INIT: begin
        if (abort) begin
          state_next  = SEQ_IDLE;
          reject_next = 1'b1;
          reason_next = REJECT_ABORTED;
        end else if (!vec_init && build_mode_q) begin
          state_next = SEQ_UNIT;
          phase_next = PHASE_BUILD;
          start_next[UNIT_BUILD] = 1'b1;
        end else if (!vec_init) begin
          state_next = SEQ_WAIT;
          phase_next = PHASE_WAIT;
        end
      end

      SEQ_WAIT: begin
        if (abort) begin
          state_next  = SEQ_IDLE;
          reject_next = 1'b1;
          reason_next = REJECT_ABORTED;
        end else if (guard_tripped) begin
          state_next  = SEQ_IDLE;
          reject_next = 1'b1;
          reason_next = REJECT_GUARD;
        end else if (!ready) begin
          settle_count_next = '0;
        end else if (settle_count_q == settle) begin
          state_next = SEQ_CAPTURE;
          phase_next = PHASE_CAPTURE;
        end else begin
          settle_count_next = settle_count_q + 1'b1;
        end
      end

      SEQ_CAPTURE: begin
        if (abort) begin
          state_next  = SEQ_IDLE;
          reject_next = 1'b1;
          reason_next = REJECT_ABORTED;
        end else if (guard_tripped) begin
          state_next  = SEQ_IDLE;
          reject_next = 1'b1;
          reason_next = REJECT_GUARD;
        end else if (capture_discard) begin
          if (restarts_q == restart_limit) begin
            state_next  = SEQ_IDLE;
            reject_next = 1'b1;
            reason_next = REJECT_RESTART_LIMIT;
          end else begin
            state_next = SEQ_WAIT;
            phase_next = PHASE_WAIT;
            restarts_next = restarts_q + 1'b1;
            restart_next = 1'b1;
            settle_count_next = '0;
          end
        end else if (capture_end) begin
          if (capture_verdict != REJECT_NONE) begin
            state_next  = SEQ_IDLE;
            reject_next = 1'b1;
            reason_next = capture_verdict;
          end else begin
            state_next = SEQ_UNIT;
            phase_next = PHASE_ALIGN;
            unit_next = 2'(UNIT_ALIGN);
            start_next[UNIT_ALIGN] = 1'b1;
          end
        end else if (!capture_active && !capture_begun_q && !ready) begin
          // the settle time starts again when the conditions fail before the first pair
          state_next = SEQ_WAIT;
          phase_next = PHASE_WAIT;
          settle_count_next = '0;
        end
      end

      SEQ_UNIT: begin
        if (abort || (guard_tripped && !build_mode_q)) begin
          state_next = SEQ_ABORT;
          abort_next[unit_q] = 1'b1;
          pending_reason_next = abort ? REJECT_ABORTED : REJECT_GUARD;
        end else if (current_reject) begin
          state_next  = SEQ_IDLE;
          reject_next = 1'b1;
          reason_next = current_reason;
        end else if (current_done) begin
          unique case (phase_q)
            PHASE_ALIGN: begin
              phase_next = PHASE_ACCUM;
              unit_next = 2'(UNIT_GRAM);
              start_next[UNIT_GRAM] = 1'b1;
            end
            PHASE_ACCUM: begin
              phase_next = PHASE_SOLVE;
              unit_next = 2'(UNIT_SOLVE);
              start_next[UNIT_SOLVE] = 1'b1;
            end
            PHASE_SOLVE: begin
              phase_next = PHASE_BUILD;
              unit_next = 2'(UNIT_BUILD);
              start_next[UNIT_BUILD] = 1'b1;
              late_abort_next = 1'b0;
            end
            default: begin
              state_next = SEQ_SWAP;
              phase_next = PHASE_SWAP;
              grant_next = 1'b1;
            end
          endcase
        end
      end

      // the grant has accepted the iteration, so an abort waits for the copy
      SEQ_SWAP: begin
        if (abort) begin
          late_abort_next = 1'b1;
        end
        if (build_phase.swapped) begin
          accepted = !build_mode_q;
          late_abort_next = 1'b0;
          if (!build_mode_q) begin
            iteration_next = iteration_q + 1'b1;
          end
          if (late_abort_q || abort) begin
            state_next  = SEQ_IDLE;
            reject_next = 1'b1;
            reason_next = REJECT_ABORTED;
          end else if (build_mode_q) begin
            state_next = SEQ_IDLE;
          end else if (iteration_q + 1'b1 == iter_count) begin
            state_next = SEQ_IDLE;
            done_next  = 1'b1;
          end else begin
            state_next = SEQ_WAIT;
            phase_next = PHASE_WAIT;
            restarts_next = '0;
            settle_count_next = '0;
          end
        end
      end

      SEQ_ABORT: begin
        if (current_abort_ack) begin
          state_next  = SEQ_IDLE;
          abort_next  = '0;
          reject_next = 1'b1;
          reason_next = pending_reason_q;
        end
      end

      default: state_next = SEQ_IDLE;
    endcase

    if (state_next == SEQ_IDLE) begin
      phase_next = PHASE_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      phase_q <= PHASE_IDLE;
      build_mode_q <= 1'b0;
      unit_q <= '0;
      start_q <= '0;
      abort_q <= '0;
      grant_q <= 1'b0;
      late_abort_q <= 1'b0;
      reason_q <= REJECT_NONE;
      pending_reason_q <= REJECT_NONE;
      iteration_q <= '0;
      restarts_q <= '0;
      settle_count_q <= '0;
      done_q <= 1'b0;
      reject_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      state_q <= state_next;
      phase_q <= phase_next;
      if (state_q == SEQ_IDLE) begin
        build_mode_q <= build_start && !adapt_start;
      end
      unit_q <= unit_next;
      start_q <= start_next;
      abort_q <= abort_next;
      grant_q <= grant_next;
      late_abort_q <= late_abort_next;
      reason_q <= reason_next;
      pending_reason_q <= pending_reason_next;
      iteration_q <= iteration_next;
      restarts_q <= restarts_next;
      settle_count_q <= settle_count_next;
      done_q <= done_next;
      reject_q <= reject_next;
      restart_q <= restart_next;
    end
  end

  // cycle counts, every cycle of an iteration belongs to exactly one phase
  assign phase_total = (phase_cycles_q == CYCLE_MAX) ? CYCLE_MAX : phase_cycles_q + 1'b1;
  assign iter_total = (iter_cycles_q == CYCLE_MAX) ? CYCLE_MAX : iter_cycles_q + 1'b1;
  assign phase_closes = (phase_q != PHASE_IDLE) && (phase_next != phase_q)
      && !(phase_q == PHASE_BUILD && phase_next == PHASE_SWAP);

  always_comb begin
    unique case (phase_q)
      PHASE_WAIT: slot = 3'(SLOT_WAIT);
      PHASE_CAPTURE: slot = 3'(SLOT_CAPTURE);
      PHASE_ALIGN: slot = 3'(SLOT_ALIGN);
      PHASE_ACCUM: slot = 3'(SLOT_ACCUM);
      PHASE_SOLVE: slot = 3'(SLOT_SOLVE);
      default: slot = 3'(SLOT_BUILD);
    endcase
  end

  // A closing phase or an accepted iteration is recorded a clock later from the counter,
  // which has counted on, so the phase answers of the units reach a few flops and not the
  // write enables of the count registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_write_q <= '0;
    end else begin
      for (int unsigned index = 0; index < SLOT_ITER; index++) begin
        count_write_q[index] <= phase_closes && (slot == 3'(index));
      end
      count_write_q[SLOT_ITER] <= accepted;
    end
  end

  assign phase_closed = |count_write_q[SLOT_ITER-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_cycles_q <= '0;
      iter_cycles_q  <= '0;
    end else begin
      if (phase_q == PHASE_IDLE) begin
        phase_cycles_q <= '0;
      end else if (phase_closed) begin
        phase_cycles_q <= CYCLE_WIDTH'(1);
      end else begin
        phase_cycles_q <= phase_total;
      end

      if (phase_q == PHASE_IDLE || build_mode_q) begin
        iter_cycles_q <= '0;
      end else if (count_write_q[SLOT_ITER]) begin
        iter_cycles_q <= CYCLE_WIDTH'(1);
      end else begin
        iter_cycles_q <= iter_total;
      end
    end
  end

  // count registers on gated clocks, open in reset
  for (genvar index = 0; index < COUNT_SLOTS; index++) begin : g_count
    logic count_clk;
    logic [CYCLE_WIDTH-1:0] count_q;

    hmp_clock_gate u_count_gate (
        .clk(clk),
        .enable(!rst_n || count_write_q[index]),
        .gated_clk(count_clk)
    );

    always_ff @(posedge count_clk) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (index == SLOT_ITER) begin
        count_q <= iter_cycles_q;
      end else begin
        count_q <= phase_cycles_q;
      end
    end

    assign counts[index] = count_q;
  end

  // phase ports
  assign align_phase.start = start_q[UNIT_ALIGN];
  assign gram_phase.start = start_q[UNIT_GRAM];
  assign solve_phase.start = start_q[UNIT_SOLVE];
  assign build_phase.start = start_q[UNIT_BUILD];
  assign align_phase.abort = abort_q[UNIT_ALIGN];
  assign gram_phase.abort = abort_q[UNIT_GRAM];
  assign solve_phase.abort = abort_q[UNIT_SOLVE];
  assign build_phase.abort = abort_q[UNIT_BUILD];
  assign align_phase.grant = 1'b0;
  assign gram_phase.grant = 1'b0;
  assign solve_phase.grant = 1'b0;
  assign build_phase.grant = grant_q;

  // capture engine
  assign capture_arm = state_q == SEQ_CAPTURE;

  // status
  assign adapt_busy = (state_q != SEQ_IDLE) && !build_mode_q;
  assign build_busy = (state_q != SEQ_IDLE) && build_mode_q;
  assign phase = phase_q;
  assign next_phase = phase_next;
  assign iteration = iteration_q;
  assign adapt_done = done_q;
  assign adapt_reject = reject_q;
  assign reason = reason_q;
  assign restart = restart_q;
  assign cycles = counts;

  logic unused_swapped;
  assign unused_swapped = align_phase.swapped ^ gram_phase.swapped ^ solve_phase.swapped;

endmodule
