module hmp_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic synced_rst_n
);

  logic [STAGES-1:0] stage_q;
  logic [  STAGES:0] stage_in;

  assign stage_in = {stage_q, rst_n};
  assign synced_rst_n = stage_in[STAGES];

  // The stages are library flops in synthesis, so they are kept as a chain and never merged
  // with or retimed into the reset leaves of the units.
`ifdef HMP_IHP_CELLS

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    sg13g2_dfrbpq_1 u_cell (
        .CLK(clk),
        .D(stage_in[stage]),
        .RESET_B(1'b1),
        .Q(stage_q[stage])
    );
  end

`else

  always_ff @(posedge clk) begin
    stage_q <= stage_in[STAGES-1:0];
  end

`endif

endmodule
