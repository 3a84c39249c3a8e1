module hmp_latch #(
    parameter int unsigned WIDTH = 1
) (
    input logic gate,
    input logic rst_n,
    input logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // The reset-pin latch is smaller than the plain latch. Its reset is always connected,
  // because a tied-off pin would cost a tie cell per latch after placement.
`ifdef HMP_IHP_CELLS

  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    sg13g2_dlhrq_1 u_cell (
        .D(d[bit_index]),
        .GATE(gate),
        .RESET_B(rst_n),
        .Q(q[bit_index])
    );
  end

`else

  logic [WIDTH-1:0] value;

  always_latch begin
    if (!rst_n) begin
      value = '0;
    end else if (gate) begin
      value = d;
    end
  end

  assign q = value;

`endif

endmodule
