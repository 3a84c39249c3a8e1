module hmp_regs_field #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input logic clk,
    input logic rst_n,
    input logic write,
    input logic [WIDTH-1:0] data,
    output logic [WIDTH-1:0] value
);

  logic gated_clk;

  // the gate also opens in reset to load the reset value
  hmp_clock_gate u_gate (
      .clk(clk),
      .enable(write || !rst_n),
      .gated_clk(gated_clk)
  );

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      value <= RESET;
    end else begin
      value <= data;
    end
  end

endmodule
