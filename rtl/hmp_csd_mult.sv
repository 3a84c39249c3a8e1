module hmp_csd_mult #(
    parameter int COEF = 1,
    parameter int unsigned IN_WIDTH = 17,
    parameter int unsigned OUT_WIDTH = 36
) (
    input logic clk,
    input logic signed [IN_WIDTH-1:0] operand,
    output logic signed [OUT_WIDTH-1:0] product
);

  // a 20-digit form holds any coefficient of up to 19 bits
  localparam int unsigned DIGITS = 20;

  typedef logic [DIGITS-1:0] digit_mask_t;

  // non-adjacent form, one mask per digit sign
  function automatic digit_mask_t csd_mask(int value, bit negative);
    digit_mask_t mask = '0;
    int rest = value;
    for (int d = 0; d < DIGITS; d++) begin
      if ((rest & 1) != 0) begin
        if ((rest & 3) == 1) begin
          mask[d] = !negative;
          rest = rest - 1;
        end else begin
          mask[d] = negative;
          rest = rest + 1;
        end
      end
      rest = rest >>> 1;
    end
    return mask;
  endfunction

  localparam digit_mask_t PLUS = csd_mask(COEF, 1'b0);
  localparam digit_mask_t MINUS = csd_mask(COEF, 1'b1);

  logic signed [OUT_WIDTH-1:0] extended;
  logic signed [OUT_WIDTH-1:0] sum;

  assign extended = OUT_WIDTH'(operand);

  always_comb begin
    sum = '0;
    for (int d = 0; d < DIGITS; d++) begin
      if (PLUS[d]) begin
        sum = sum + (extended <<< d);
      end else if (MINUS[d]) begin
        sum = sum - (extended <<< d);
      end
    end
  end

  always_ff @(posedge clk) begin
    product <= sum;
  end

endmodule
