module hmp_fv_reset (
    input  logic clk,
    input  logic rst_n,
    output logic check
);

  // The proofs start from any state, so checks wait for the first reset to end.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
  end

  assign check = reset_seen_q && rst_n;

endmodule
