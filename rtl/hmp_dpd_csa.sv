module hmp_dpd_csa #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned TERMS = 3
) (
    input  logic [WIDTH-1:0] terms[TERMS],
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  if (TERMS < 2) begin : g_terms_check
    $error("hmp_dpd_csa: TERMS must be at least 2");
  end

  // one 3:2 compressor per term after the first two, modulo 2^WIDTH
  always_comb begin
    logic [WIDTH-1:0] next_sum;
    sum   = terms[0];
    carry = terms[1];
    for (int term = 2; term < TERMS; term++) begin
      next_sum = sum ^ carry ^ terms[term];
      carry = ((sum & carry) | (sum & terms[term]) | (carry & terms[term])) << 1;
      sum = next_sum;
    end
  end

endmodule
