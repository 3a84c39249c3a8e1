module hmp_align_divider #(
    parameter int unsigned WIDTH = 48,
    parameter int unsigned QUOTIENT_WIDTH = 17
) (
    input logic clk,
    input logic rst_n,

    // operands, loaded separately and held until the next load
    input logic dividend_load,
    input logic [WIDTH-1:0] dividend,
    input logic divisor_load,
    input logic [WIDTH-1:0] divisor,

    input logic start,
    output logic done,
    output logic [QUOTIENT_WIDTH-1:0] quotient
);

  localparam int unsigned COUNT_WIDTH = $clog2(QUOTIENT_WIDTH + 1);

  logic [WIDTH-1:0] divisor_held;
  logic [COUNT_WIDTH-1:0] count;
  logic busy;

  // The partial remainder is held already shifted for the next step, and a load stores the
  // dividend unshifted, so the first step compares without a shift and no first-step flag
  // sits in front of the subtractor. A start must follow its dividend load.
  logic [WIDTH:0] shifted;
  logic [WIDTH+1:0] difference;
  logic [WIDTH-1:0] remainder;
  logic take;

  assign difference = {1'b0, shifted} - {2'b00, divisor_held};
  assign take = ~difference[WIDTH+1];
  assign remainder = take ? difference[WIDTH-1:0] : shifted[WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      count <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy  <= 1'b1;
        count <= COUNT_WIDTH'(QUOTIENT_WIDTH);
      end else if (busy) begin
        count <= count - 1'b1;
        if (count == COUNT_WIDTH'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dividend_load) begin
      shifted <= {1'b0, dividend};
    end else if (busy) begin
      shifted <= {remainder, 1'b0};
    end
    if (divisor_load) begin
      divisor_held <= divisor;
    end
    if (start) begin
      quotient <= '0;
    end else if (busy) begin
      quotient <= {quotient[QUOTIENT_WIDTH-2:0], take};
    end
  end

endmodule
