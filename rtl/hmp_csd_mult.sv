module hmp_csd_mult
  import hmp_carrier_csd_pkg::*;
#(
    parameter int COEF = 1,
    parameter int unsigned IN_WIDTH = 17,
    parameter int unsigned OUT_WIDTH = 36
) (
    input  logic signed [ IN_WIDTH-1:0] operand,
    output logic signed [OUT_WIDTH-1:0] product
);

  localparam digit_mask_t PLUS = csd_mask(COEF, 1'b0);
  localparam digit_mask_t MINUS = csd_mask(COEF, 1'b1);

  logic signed [OUT_WIDTH-1:0] extended;

  assign extended = OUT_WIDTH'(operand);

  always_comb begin
    product = '0;
    for (int d = 0; d < CSD_DIGITS; d++) begin
      if (PLUS[d]) begin
        product = product + (extended <<< d);
      end else if (MINUS[d]) begin
        product = product - (extended <<< d);
      end
    end
  end

endmodule
