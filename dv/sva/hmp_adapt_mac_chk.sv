module hmp_adapt_mac_chk
  import hmp_pkg::*;
#(
    // Booth digits of the upper and lower halves of an operand, three bits each
    localparam int unsigned DIGIT_BITS = 3 * ((ARRAY_WIDTH - ARRAY_WIDTH / 2 + 1) / 2 +
        (ARRAY_WIDTH / 2 + 2) / 2)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] word_exponent,
    input logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] term_shift,
    input logic add_enable,
    input logic [MAC_LANES-1:0] add_clear,
    input logic [MAC_LANES-1:0][ARRAY_ACC_WIDTH-1:0] term_re,
    input logic [MAC_LANES-1:0][ARRAY_ACC_WIDTH-1:0] term_im,
    input logic acc_valid,
    input logic [MAC_LANES-1:0][ARRAY_ACC_WIDTH-1:0] acc_re,
    input logic [MAC_LANES-1:0][ARRAY_ACC_WIDTH-1:0] acc_im,
    input logic [MAC_LANES-1:0][2*DIGIT_BITS-1:0] operand_a,
    input logic [MAC_LANES-1:0][2*DIGIT_BITS-1:0] operand_a_copy,
    input logic [MAC_LANES-1:0][GRAM_ROUND_SHIFT:0] shift_select,
    input logic [MAC_LANES-1:0][GRAM_ROUND_SHIFT:0] shift_copy
);

  logic [MAC_LATENCY-1:0] issued_q;

  // The array's reset is a leaf register, which holds no known value before the first edge
  // in reset, so the checks start once a reset has been seen.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[MAC_LATENCY-2:0], enable};
    end
  end

  // a result appears exactly MAC_LATENCY cycles after its issue, and only then
  valid_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acc_valid == issued_q[MAC_LATENCY-1]);

  // accumulators hold between results
  acc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !acc_valid && !$past(
      !rst_n
  ) |-> $stable(
      acc_re
  ) && $stable(
      acc_im
  ));

  // Every issue names a word exponent of 0 to GRAM_ROUND_SHIFT, and its term shift leaves the
  // bias of the word within the rounding constant.
  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_exponent
    exponent_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        enable |-> 32'(word_exponent[lane]) <= GRAM_ROUND_SHIFT);
    shift_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        enable |-> 32'(word_exponent[lane]) + 32'(term_shift[lane]) <= GRAM_ROUND_SHIFT);
  end

  // No accumulator add overflows: operands of one sign never give a sum of the other.
  function automatic logic overflows(logic [ARRAY_ACC_WIDTH-1:0] accumulator,
                                     logic [ARRAY_ACC_WIDTH-1:0] term);
    logic [ARRAY_ACC_WIDTH-1:0] total;
    total = accumulator + term;
    return (accumulator[ARRAY_ACC_WIDTH-1] == term[ARRAY_ACC_WIDTH-1]) &&
        (total[ARRAY_ACC_WIDTH-1] != accumulator[ARRAY_ACC_WIDTH-1]);
  endfunction

  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_overflow
    acc_re_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        add_enable && !add_clear[lane] |-> !overflows(
        acc_re[lane], term_re[lane]
    ));
    acc_im_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        add_enable && !add_clear[lane] |-> !overflows(
        acc_im[lane], term_im[lane]
    ));
  end

  // every kept copy of the digits of an a operand equals its original
  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_lane
    operand_a_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) operand_a_copy[lane] == operand_a[lane]);
    shift_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) shift_copy[lane] == shift_select[lane]);
  end

endmodule

bind hmp_adapt_mac hmp_adapt_mac_chk u_adapt_mac_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(mac.enable),
    .word_exponent(word_exponent),
    .term_shift(term_shift),
    .add_enable(sum_enable_q),
    .add_clear(sum_clear_q),
    .term_re({g_lane[3].term_re, g_lane[2].term_re, g_lane[1].term_re, g_lane[0].term_re}),
    .term_im({g_lane[3].term_im, g_lane[2].term_im, g_lane[1].term_im, g_lane[0].term_im}),
    .acc_valid(mac.acc_valid),
    .acc_re(mac.acc_re),
    .acc_im(mac.acc_im),
    .operand_a({
      {g_lane[3].a_im_digits_q, g_lane[3].a_re_digits_q},
      {g_lane[2].a_im_digits_q, g_lane[2].a_re_digits_q},
      {g_lane[1].a_im_digits_q, g_lane[1].a_re_digits_q},
      {g_lane[0].a_im_digits_q, g_lane[0].a_re_digits_q}
    }),
    .operand_a_copy({
      {g_lane[3].a_im_digits_copy, g_lane[3].a_re_digits_copy},
      {g_lane[2].a_im_digits_copy, g_lane[2].a_re_digits_copy},
      {g_lane[1].a_im_digits_copy, g_lane[1].a_re_digits_copy},
      {g_lane[0].a_im_digits_copy, g_lane[0].a_re_digits_copy}
    }),
    .shift_select({sum_shift_q[3], sum_shift_q[2], sum_shift_q[1], sum_shift_q[0]}),
    .shift_copy({
      g_lane[3].sum_shift_copy,
      g_lane[2].sum_shift_copy,
      g_lane[1].sum_shift_copy,
      g_lane[0].sum_shift_copy
    })
);
