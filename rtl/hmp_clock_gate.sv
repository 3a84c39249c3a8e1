module hmp_clock_gate (
    input logic clk,
    input logic enable,
    output logic gated_clk
);

`ifdef HMP_IHP_CELLS

  sg13g2_lgcp_1 u_cell (
      .CLK(clk),
      .GATE(enable),
      .GCLK(gated_clk)
  );

`else

  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gated_clk = clk & enable_latched;

`endif

endmodule
