module hmp_dpd_csa #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned TERMS = 3
) (
    input  logic [WIDTH-1:0] terms[TERMS],
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // each level compresses groups of three terms to two, modulo 2^WIDTH
  localparam int unsigned GROUPS = TERMS / 3;
  localparam int unsigned LEFT_OVER = TERMS - 3 * GROUPS;
  localparam int unsigned NEXT_TERMS = 2 * GROUPS + LEFT_OVER;

  if (TERMS < 2) begin : g_terms_check
    $error("hmp_dpd_csa: TERMS must be at least 2");
  end

  if (TERMS == 2) begin : g_done
    assign sum   = terms[0];
    assign carry = terms[1];
  end else begin : g_level
    logic [WIDTH-1:0] reduced[NEXT_TERMS];

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;

      assign a = terms[3*group];
      assign b = terms[3*group+1];
      assign c = terms[3*group+2];
      assign reduced[2*group] = a ^ b ^ c;
      assign reduced[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar term = 0; term < LEFT_OVER; term++) begin : g_pass
      assign reduced[2*GROUPS+term] = terms[3*GROUPS+term];
    end

    hmp_dpd_csa #(
        .WIDTH(WIDTH),
        .TERMS(NEXT_TERMS)
    ) u_next (
        .terms(reduced),
        .sum  (sum),
        .carry(carry)
    );
  end

endmodule
