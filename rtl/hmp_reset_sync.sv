module hmp_reset_sync #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned LEAVES = 1
) (
    input logic clk,
    input logic rst_n,
    output logic [LEAVES-1:0] leaf_rst_n
);

  logic [STAGES-1:0] stage_q;
  logic [STAGES:0] stage_in;
  logic synced_rst_n;

  assign stage_in = {stage_q, rst_n};
  assign synced_rst_n = stage_in[STAGES];

  // The stages and leaves are library flops in synthesis, so the leaves, which all have
  // the same input, are not merged into one flop that drives every unit across the die.
`ifdef HMP_IHP_CELLS

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    sg13g2_dfrbpq_1 u_cell (
        .CLK(clk),
        .D(stage_in[stage]),
        .RESET_B(1'b1),
        .Q(stage_q[stage])
    );
  end

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    sg13g2_dfrbpq_1 u_cell (
        .CLK(clk),
        .D(synced_rst_n),
        .RESET_B(1'b1),
        .Q(leaf_rst_n[leaf])
    );
  end

`else

  always_ff @(posedge clk) begin
    stage_q <= stage_in[STAGES-1:0];
    leaf_rst_n <= {LEAVES{synced_rst_n}};
  end

`endif

endmodule
