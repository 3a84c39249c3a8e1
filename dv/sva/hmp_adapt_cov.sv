module hmp_adapt_cov (
    input logic clk,
    input logic rst_n,
    input logic tdd_tx_on,
    input logic adapt_start,
    input logic build_start,
    input logic abort_command,
    input logic adapt_busy,
    input logic build_busy,
    input hmp_pkg::phase_e phase,
    input logic adapt_reject,
    input logic adapt_done,
    input hmp_pkg::reject_e reason,
    input logic restart,
    input logic [3:0] phase_abort,
    input logic [3:0] phase_abort_ack
);

  typedef enum int unsigned {
    KIND_NONE,
    KIND_RUN,
    KIND_BUILD
  } kind_e;

  // -Wall reports the members that verilator adds to every covergroup, and each sample()
  // argument as hiding itself
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_adapt_reject with function sample (
      kind_e kind,
      hmp_pkg::reject_e why
  );
    cp_run_reason: coverpoint why iff (kind == KIND_RUN) {
      bins saturated = {hmp_pkg::REJECT_SATURATED};
      bins silent = {hmp_pkg::REJECT_SILENT};
      bins restart_limit = {hmp_pkg::REJECT_RESTART_LIMIT};
      bins align_range = {hmp_pkg::REJECT_ALIGN_RANGE};
      bins pivot = {hmp_pkg::REJECT_PIVOT};
      bins gain_bound = {hmp_pkg::REJECT_GAIN_BOUND};
      bins guard = {hmp_pkg::REJECT_GUARD};
      bins aborted = {hmp_pkg::REJECT_ABORTED};
      bins lut_overflow = {hmp_pkg::REJECT_LUT_OVERFLOW};
      bins coef_range = {hmp_pkg::REJECT_COEF_RANGE};
    }
    cp_build_reason: coverpoint why iff (kind == KIND_BUILD) {
      bins gain_bound = {hmp_pkg::REJECT_GAIN_BOUND};
      bins aborted = {hmp_pkg::REJECT_ABORTED};
      bins lut_overflow = {hmp_pkg::REJECT_LUT_OVERFLOW};
    }
  endgroup

  // vector reset keeps PHASE at IDLE after the command, shown as its own bin
  covergroup cg_adapt_abort with function sample (
      kind_e kind,
      hmp_pkg::phase_e now
  );
    cp_run_phase: coverpoint now iff (kind == KIND_RUN) {
      bins vector_reset = {hmp_pkg::PHASE_IDLE};
      bins wait_tx = {hmp_pkg::PHASE_WAIT};
      bins capture = {hmp_pkg::PHASE_CAPTURE};
      bins align = {hmp_pkg::PHASE_ALIGN};
      bins accum = {hmp_pkg::PHASE_ACCUM};
      bins solving = {hmp_pkg::PHASE_SOLVE};
      bins build = {hmp_pkg::PHASE_BUILD};
      bins swap = {hmp_pkg::PHASE_SWAP};
    }
    cp_build_phase: coverpoint now iff (kind == KIND_BUILD) {
      bins vector_reset = {hmp_pkg::PHASE_IDLE};
      bins build = {hmp_pkg::PHASE_BUILD};
      bins swap = {hmp_pkg::PHASE_SWAP};
    }
    cp_kind: coverpoint kind {
      bins nothing_active = {KIND_NONE};
      bins run = {KIND_RUN};
      bins build = {KIND_BUILD};
    }
  endgroup

  covergroup cg_adapt_tdd_off with function sample (
      kind_e kind,
      hmp_pkg::phase_e now
  );
    cp_phase: coverpoint now iff (kind == KIND_RUN) {
      bins vector_reset = {hmp_pkg::PHASE_IDLE};
      bins wait_tx = {hmp_pkg::PHASE_WAIT};
      bins capture = {hmp_pkg::PHASE_CAPTURE};
      bins align = {hmp_pkg::PHASE_ALIGN};
      bins accum = {hmp_pkg::PHASE_ACCUM};
      bins solving = {hmp_pkg::PHASE_SOLVE};
      bins build = {hmp_pkg::PHASE_BUILD};
      bins swap = {hmp_pkg::PHASE_SWAP};
    }
    cp_kind: coverpoint kind {
      bins idle = {KIND_NONE};
      bins run = {KIND_RUN};
    }
  endgroup

  // phase units told to abort, and their acknowledge
  covergroup cg_adapt_phase_abort with function sample (
      int unsigned unit,
      bit acknowledged
  );
    cp_unit: coverpoint unit {
      bins align = {0};
      bins accum = {1};
      bins solving = {2};
      bins build = {3};
    }
    cp_event: coverpoint acknowledged {
      bins abort = {0};
      bins abort_ack = {1};
    }
    x_unit_event: cross cp_unit, cp_event;
  endgroup

  covergroup cg_adapt_end with function sample (
      kind_e kind,
      bit rejected,
      int unsigned restarts
  );
    cp_outcome: coverpoint {kind == KIND_BUILD, rejected} {
      bins run_done = {2'b00};
      bins run_rejected = {2'b01};
      bins build_rejected = {2'b11};
    }
    cp_restarts: coverpoint restarts iff (kind == KIND_RUN) {
      bins none = {0};
      bins restarted = {[1 : $]};
    }
  endgroup

  cg_adapt_reject reject_cg = new();
  cg_adapt_abort abort_cg = new();
  cg_adapt_tdd_off tdd_cg = new();
  cg_adapt_phase_abort phase_abort_cg = new();
  cg_adapt_end end_cg = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // the last command, and whether a run or build is active now
  kind_e kind_last;
  kind_e kind;
  logic tdd_previous;
  int unsigned restarts;

  assign kind = (adapt_busy || build_busy) ? kind_last : KIND_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_last <= KIND_NONE;
      tdd_previous <= 1'b0;
      restarts <= 0;
    end else begin
      tdd_previous <= tdd_tx_on;
      if (adapt_start) begin
        kind_last <= KIND_RUN;
        restarts <= 0;
      end else if (build_start) begin
        kind_last <= KIND_BUILD;
      end
      if (restart) begin
        restarts <= restarts + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (adapt_reject) begin
        reject_cg.sample(kind_last, reason);
      end
      if (adapt_reject || adapt_done) begin
        end_cg.sample(kind_last, adapt_reject, restarts);
      end
      if (abort_command) begin
        abort_cg.sample(kind, phase);
      end
      if (tdd_previous && !tdd_tx_on) begin
        tdd_cg.sample(kind, phase);
      end
      for (int unsigned unit = 0; unit < 4; unit++) begin
        if (phase_abort[unit]) begin
          phase_abort_cg.sample(unit, 1'b0);
        end
        if (phase_abort_ack[unit]) begin
          phase_abort_cg.sample(unit, 1'b1);
        end
      end
    end
  end

endmodule

bind hmp_obs hmp_adapt_cov u_adapt_cov (
    .clk(clk),
    .rst_n(rst_n),
    .tdd_tx_on(tdd_tx_on),
    .adapt_start(cfg.adapt_start),
    .build_start(cfg.build_start),
    .abort_command(cfg.abort),
    .adapt_busy(cfg.adapt_busy),
    .build_busy(cfg.build_busy),
    .phase(cfg.phase),
    .adapt_reject(cfg.adapt_reject),
    .adapt_done(cfg.adapt_done),
    .reason(cfg.reason),
    .restart(cfg.restart),
    .phase_abort({build_phase.abort, solve_phase.abort, gram_phase.abort, align_phase.abort}),
    .phase_abort_ack({
      build_phase.abort_ack, solve_phase.abort_ack, gram_phase.abort_ack, align_phase.abort_ack
    })
);
