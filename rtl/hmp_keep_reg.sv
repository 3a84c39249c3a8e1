module hmp_keep_reg #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // Copies of one register that drive loads in different places are library flops in
  // synthesis, so they are not merged back into one flop that drives every load.
`ifdef HMP_IHP_CELLS

  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    sg13g2_dfrbpq_1 u_cell (
        .CLK(clk),
        .D(d[bit_index]),
        .RESET_B(1'b1),
        .Q(q[bit_index])
    );
  end

`else

  always_ff @(posedge clk) begin
    q <= d;
  end

`endif

endmodule
