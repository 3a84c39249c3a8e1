module hmp_solve_fv #(
    parameter int unsigned MEM_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input logic [15:0] mu,
    input logic [4:0] lambda,
    input logic [2:0] pivot_log2,
    input logic [hmp_pkg::POWERS-1:0][hmp_pkg::PRESCALE_WIDTH-1:0] prescale,
    input hmp_pkg::phase_e cfg_phase,
    input logic [hmp_pkg::GRAM_DATA_WIDTH-1:0] ram_rdata,
    input logic acc_valid,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_re,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_im
);

  import hmp_pkg::*;

  hmp_phase_if phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_adapt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) gram_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_mac_if mac (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.start = start;
  assign phase.abort = abort;
  assign phase.grant = 1'b0;
  assign cfg.phase = cfg_phase;
  assign cfg.mu = mu;
  assign cfg.lambda = lambda;
  assign cfg.pivot_log2 = pivot_log2;
  assign cfg.prescale = prescale;
  assign gram_ram.rdata = ram_rdata;
  assign mac.acc_valid = acc_valid;
  assign mac.acc_re = acc_re;
  assign mac.acc_im = acc_im;

  hmp_solve #(
      .MEM_DEPTH(MEM_DEPTH)
  ) u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .cfg(cfg),
      .gram_ram(gram_ram),
      .mac(mac)
  );

  // The array and RAM use of the solve is checked in simulation only (hmp_adapt_own_chk),
  // because its pipeline accounting needs more invariants than this proof carries.
  hmp_phase_fv_chk #(
      .USES(0)
  ) u_phase_chk (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .abort(abort),
      .grant(1'b0),
      .done(phase.done),
      .reject(phase.reject),
      .abort_ack(phase.abort_ack),
      .swapped(phase.swapped),
      .uses(1'b0)
  );

  // induction helpers: the solve runs only after a start
  logic [4:0] state;

  assign state = u_solve.state_q;

  busy_when_started :
  assert property (@(posedge clk) !u_phase_chk.check || (state == 5'd0) || u_phase_chk.owner_q);

  idle_after_answer :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.owner_q || (state != 5'd0) ||
      phase.done || phase.reject || phase.abort_ack);

  answers_leave :
  assert property (@(posedge clk) !u_phase_chk.check ||
      !(phase.done || phase.reject || phase.abort_ack) || (state == 5'd0));

  drain_resumes :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 5'd20) ||
      (u_solve.resume != 5'd0));

  abort_wait_short :
  assert property (@(posedge clk) !u_phase_chk.check || (u_phase_chk.abort_wait_q <= 7'd1));

endmodule
