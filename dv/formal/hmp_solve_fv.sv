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

  `include "hmp_adapt_fv_client.svh"

  // gram ram port
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) gram_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.grant = 1'b0;
  assign cfg.mu = mu;
  assign cfg.lambda = lambda;
  assign cfg.pivot_log2 = pivot_log2;
  assign cfg.prescale = prescale;
  assign gram_ram.rdata = ram_rdata;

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

  // The leaves are copies of one register, and only their arbitrary values before the first
  // clock can differ, so they are assumed equal. The checks follow the leaves, because the unit
  // leaves reset one cycle after its rst_n rises.
  always_comb begin
    assume ((&u_solve.leaf_rst_n) || !(|u_solve.leaf_rst_n));
  end

  hmp_phase_fv_chk #(
      .USES(2)
  ) u_phase_chk (
      .clk  (clk),
      .rst_n(u_solve.issue_rst_n),
      .phase(phase),
      .idle (u_solve.state_q == 5'd0),
      .uses ({mac.enable, gram_ram.enable})
  );

  // The result path has no stall, so a group's result comes a fixed number of cycles after the
  // slot of its last product, two cycles earlier for a pivot.
  localparam int unsigned RESULT_LATENCY = RAM_READ_LATENCY + MAC_LATENCY + 6;
  localparam int unsigned PIVOT_LATENCY = RESULT_LATENCY - 2;

  logic [RESULT_LATENCY-1:0] group_q;
  logic [RESULT_LATENCY-1:0] pivot_q;
  logic [RESULT_LATENCY-1:0] ram_groups;
  logic [RESULT_LATENCY-1:0] pivot_groups;
  logic [3:0] groups_in_flight;

  always_ff @(posedge clk) begin
    if (!u_solve.issue_rst_n || u_solve.flush) begin
      group_q <= '0;
      pivot_q <= '0;
    end else begin
      group_q <= {group_q[RESULT_LATENCY-2:0], u_solve.group_end};
      pivot_q <= {pivot_q[RESULT_LATENCY-2:0], u_solve.state_q == 5'd6};
    end
  end

  assign ram_groups = group_q & ~pivot_q;
  assign pivot_groups = group_q & pivot_q & RESULT_LATENCY'((1 << PIVOT_LATENCY) - 1);
  assign groups_in_flight = 4'($countones(ram_groups)) + 4'($countones(pivot_groups));

  result_latency :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_solve.write_now == ram_groups[RESULT_LATENCY-1]));

  pivot_latency :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_solve.pivot_valid == pivot_groups[PIVOT_LATENCY-1]));

  // induction helpers: the group count is the groups in flight
  outstanding_counts_groups :
  assert property (@(posedge clk) !u_phase_chk.check || (u_solve.outstanding_q == groups_in_flight));

  drain_resumes :
  assert property (@(posedge clk) !u_phase_chk.check || (u_solve.state_q != 5'd20) ||
      (u_solve.resume != 5'd0));

endmodule
