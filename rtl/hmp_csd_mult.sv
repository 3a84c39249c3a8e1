module hmp_csd_mult
  import hmp_carrier_csd_pkg::*;
#(
    parameter int COEF = 1,
    parameter int unsigned IN_WIDTH = 17,
    parameter int unsigned OUT_WIDTH = 36,
    parameter int unsigned TRUNC = 0
) (
    input  logic signed [ IN_WIDTH-1:0] operand,
    output logic signed [OUT_WIDTH-1:0] product
);

  localparam digit_mask_t PLUS = csd_mask(COEF, 1'b0);
  localparam digit_mask_t MINUS = csd_mask(COEF, 1'b1);

  // a positive digit starts the sum where there is one, so no negation is needed
  localparam int unsigned FIRST = (PLUS != '0) ? lowest_digit(PLUS) : lowest_digit(MINUS);

  logic signed [OUT_WIDTH-1:0] extended;
  logic signed [OUT_WIDTH-1:0] term[CSD_DIGITS];

  assign extended = OUT_WIDTH'(operand);

  // the product is in units of 2^TRUNC, and each digit term below that is
  // floored before its sign applies
  for (genvar d = 0; d < CSD_DIGITS; d++) begin : g_digit
    if (d >= TRUNC) begin : g_exact
      assign term[d] = extended <<< (d - TRUNC);
    end else begin : g_floored
      assign term[d] = extended >>> (TRUNC - d);
    end
  end

  always_comb begin
    if (PLUS[FIRST]) begin
      product = term[FIRST];
    end else begin
      product = -term[FIRST];
    end
    for (int d = 0; d < CSD_DIGITS; d++) begin
      if (d != FIRST) begin
        if (PLUS[d]) begin
          product = product + term[d];
        end else if (MINUS[d]) begin
          product = product - term[d];
        end
      end
    end
  end

endmodule
