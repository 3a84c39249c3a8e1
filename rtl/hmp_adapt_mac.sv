module hmp_adapt_mac
  import hmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hmp_mac_if.array mac
);

  localparam int unsigned PRODUCT_WIDTH = 2 * MAC_WIDTH;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 1;

  typedef logic signed [MAC_WIDTH-1:0] operand_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [ACC_WIDTH-1:0] acc_t;

  // operand stage
  logic operand_enable_q;
  logic [MAC_LANES-1:0] operand_clear_q;
  logic operand_negate_im_q;
  logic operand_negate_re_q;
  operand_t operand_a_re_q[MAC_LANES];
  operand_t operand_a_im_q[MAC_LANES];
  operand_t operand_b_re_q[MAC_LANES];
  operand_t operand_b_im_q[MAC_LANES];
  operand_t operand_x_im_q[MAC_LANES];
  operand_t operand_x_re_q[MAC_LANES];

  // products and sums, one stage
  product_t product[MAC_LANES][4];

  // sum stage
  logic sum_enable_q;
  logic [MAC_LANES-1:0] sum_clear_q;
  sum_t sum_re_q[MAC_LANES];
  sum_t sum_im_q[MAC_LANES];

  // accumulators
  logic acc_clk;
  logic acc_valid_q;
  acc_t acc_re_q[MAC_LANES];
  acc_t acc_im_q[MAC_LANES];

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_enable_q <= 1'b0;
      sum_enable_q <= 1'b0;
      acc_valid_q <= 1'b0;
    end else begin
      operand_enable_q <= mac.enable;
      sum_enable_q <= operand_enable_q;
      acc_valid_q <= sum_enable_q;
    end
  end

  always_ff @(posedge clk) begin
    operand_clear_q <= mac.clear;
    operand_negate_re_q <= (mac.op == MAC_MUL);
    operand_negate_im_q <= (mac.op == MAC_MUL_CONJ);
    sum_clear_q <= operand_clear_q;
  end

  // The accumulators hold between issues, so they run on a gated clock instead of an enable
  // multiplexer per flop.
  hmp_clock_gate u_acc_gate (
      .clk(clk),
      .enable(sum_enable_q),
      .gated_clk(acc_clk)
  );

  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_lane
    // second operand of the imaginary products, c for a correlation
    always_ff @(posedge clk) begin
      operand_a_re_q[lane] <= mac.a_re[lane];
      operand_a_im_q[lane] <= mac.a_im[lane];
      operand_b_re_q[lane] <= mac.b_re[lane];
      operand_b_im_q[lane] <= mac.b_im[lane];
      if (mac.op == MAC_CORR) begin
        operand_x_re_q[lane] <= mac.c_re[lane];
        operand_x_im_q[lane] <= mac.c_im[lane];
      end else begin
        operand_x_re_q[lane] <= mac.b_im[lane];
        operand_x_im_q[lane] <= mac.b_re[lane];
      end
    end

    // four real products and their real and imaginary sums
    assign product[lane][0] = operand_a_re_q[lane] * operand_b_re_q[lane];
    assign product[lane][1] = operand_a_im_q[lane] * operand_b_im_q[lane];
    assign product[lane][2] = operand_a_re_q[lane] * operand_x_re_q[lane];
    assign product[lane][3] = operand_a_im_q[lane] * operand_x_im_q[lane];

    always_ff @(posedge clk) begin
      if (operand_negate_re_q) begin
        sum_re_q[lane] <= SUM_WIDTH'(product[lane][0]) - SUM_WIDTH'(product[lane][1]);
      end else begin
        sum_re_q[lane] <= SUM_WIDTH'(product[lane][0]) + SUM_WIDTH'(product[lane][1]);
      end
      if (operand_negate_im_q) begin
        sum_im_q[lane] <= SUM_WIDTH'(product[lane][3]) - SUM_WIDTH'(product[lane][2]);
      end else begin
        sum_im_q[lane] <= SUM_WIDTH'(product[lane][3]) + SUM_WIDTH'(product[lane][2]);
      end
    end

    // accumulate
    always_ff @(posedge acc_clk) begin
      if (sum_clear_q[lane]) begin
        acc_re_q[lane] <= ACC_WIDTH'(sum_re_q[lane]);
        acc_im_q[lane] <= ACC_WIDTH'(sum_im_q[lane]);
      end else begin
        acc_re_q[lane] <= acc_re_q[lane] + ACC_WIDTH'(sum_re_q[lane]);
        acc_im_q[lane] <= acc_im_q[lane] + ACC_WIDTH'(sum_im_q[lane]);
      end
    end

    assign mac.acc_re[lane] = acc_re_q[lane];
    assign mac.acc_im[lane] = acc_im_q[lane];
  end

  assign mac.acc_valid = acc_valid_q;

endmodule
