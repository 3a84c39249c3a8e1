module hmp_adapt_mac
  import hmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // a clear issued with clear_bias high starts the accumulators at half an LSB of a Gram word
    input logic clear_bias,

    hmp_mac_if.array mac
);

  localparam int unsigned PRODUCT_WIDTH = 2 * ARRAY_WIDTH;
  localparam int unsigned SUM_WIDTH = PRODUCT_WIDTH + 1;

  typedef logic signed [ARRAY_WIDTH-1:0] operand_t;
  typedef logic signed [PRODUCT_WIDTH-1:0] product_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [ARRAY_ACC_WIDTH-1:0] acc_t;

  localparam acc_t ROUND_BIAS = acc_t'(1) <<< (GRAM_ROUND_SHIFT - 1);

  // operand stage
  logic operand_enable_q;
  logic [MAC_LANES-1:0] operand_clear_q;
  logic operand_bias_q;
  logic operand_negate_im_q;
  logic operand_negate_re_q;
  operand_t operand_a_re_q[MAC_LANES];
  operand_t operand_a_im_q[MAC_LANES];
  operand_t operand_b_re_q[MAC_LANES];
  operand_t operand_b_im_q[MAC_LANES];
  operand_t operand_x_im_q[MAC_LANES];
  operand_t operand_x_re_q[MAC_LANES];

  // product stage
  product_t product[MAC_LANES][4];
  logic product_enable_q;
  logic [MAC_LANES-1:0] product_clear_q;
  logic product_bias_q;
  logic [MAC_LANES-1:0] product_negate_im_q;
  logic [MAC_LANES-1:0] product_negate_re_q;
  product_t product_q[MAC_LANES][4];

  // sum stage
  logic sum_enable_q;
  logic [MAC_LANES-1:0] sum_clear_q;
  logic sum_bias_q;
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
      product_enable_q <= 1'b0;
      sum_enable_q <= 1'b0;
      acc_valid_q <= 1'b0;
    end else begin
      operand_enable_q <= mac.enable;
      product_enable_q <= operand_enable_q;
      sum_enable_q <= product_enable_q;
      acc_valid_q <= sum_enable_q;
    end
  end

  always_ff @(posedge clk) begin
    operand_clear_q <= mac.clear;
    operand_bias_q <= clear_bias;
    operand_negate_re_q <= (mac.op == MAC_MUL);
    operand_negate_im_q <= (mac.op == MAC_MUL_CONJ);
    product_clear_q <= operand_clear_q;
    product_bias_q <= operand_bias_q;
    sum_clear_q <= product_clear_q;
    sum_bias_q <= product_bias_q;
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

    // four real products
    assign product[lane][0] = operand_a_re_q[lane] * operand_b_re_q[lane];
    assign product[lane][1] = operand_a_im_q[lane] * operand_b_im_q[lane];
    assign product[lane][2] = operand_a_re_q[lane] * operand_x_re_q[lane];
    assign product[lane][3] = operand_a_im_q[lane] * operand_x_im_q[lane];

    // The products are registered before their sums because a product and its sum do not fit
    // one clock after placement.
    always_ff @(posedge clk) begin
      for (int term = 0; term < 4; term++) begin
        product_q[lane][term] <= product[lane][term];
      end
    end

    // Every lane takes its own copy of the negate flags, because one flag register spread
    // over the four lanes of sum adders misses the clock after placement.
    hmp_keep_reg #(
        .WIDTH(2)
    ) u_negate (
        .clk(clk),
        .d  ({operand_negate_im_q, operand_negate_re_q}),
        .q  ({product_negate_im_q[lane], product_negate_re_q[lane]})
    );

    // real and imaginary sums
    always_ff @(posedge clk) begin
      if (product_negate_re_q[lane]) begin
        sum_re_q[lane] <= SUM_WIDTH'(product_q[lane][0]) - SUM_WIDTH'(product_q[lane][1]);
      end else begin
        sum_re_q[lane] <= SUM_WIDTH'(product_q[lane][0]) + SUM_WIDTH'(product_q[lane][1]);
      end
      if (product_negate_im_q[lane]) begin
        sum_im_q[lane] <= SUM_WIDTH'(product_q[lane][3]) - SUM_WIDTH'(product_q[lane][2]);
      end else begin
        sum_im_q[lane] <= SUM_WIDTH'(product_q[lane][3]) + SUM_WIDTH'(product_q[lane][2]);
      end
    end

    // A clear starts from the sum alone, or from the sum and the bias. The clear selects
    // after the adders, because a select in front of the accumulator adders misses the clock
    // after placement.
    acc_t acc_start;
    acc_t first_re;
    acc_t first_im;

    assign acc_start = sum_bias_q ? ROUND_BIAS : '0;
    assign first_re  = ARRAY_ACC_WIDTH'(sum_re_q[lane]) + acc_start;
    assign first_im  = ARRAY_ACC_WIDTH'(sum_im_q[lane]) + acc_start;

    always_ff @(posedge acc_clk) begin
      if (sum_clear_q[lane]) begin
        acc_re_q[lane] <= first_re;
        acc_im_q[lane] <= first_im;
      end else begin
        acc_re_q[lane] <= acc_re_q[lane] + ARRAY_ACC_WIDTH'(sum_re_q[lane]);
        acc_im_q[lane] <= acc_im_q[lane] + ARRAY_ACC_WIDTH'(sum_im_q[lane]);
      end
    end

    assign mac.acc_re[lane] = acc_re_q[lane];
    assign mac.acc_im[lane] = acc_im_q[lane];
  end

  assign mac.acc_valid = acc_valid_q;

endmodule
