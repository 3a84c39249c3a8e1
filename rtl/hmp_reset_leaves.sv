module hmp_reset_leaves #(
    parameter int unsigned LEAVES = 1
) (
    input logic clk,
    input logic rst_n,
    output logic [LEAVES-1:0] leaf_rst_n
);

  hmp_keep_reg #(
      .WIDTH(LEAVES)
  ) u_leaf (
      .clk(clk),
      .d({LEAVES{rst_n}}),
      .q(leaf_rst_n)
  );

endmodule
