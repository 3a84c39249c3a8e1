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
    input logic acc_valid,
    input logic [MAC_LANES-1:0][ARRAY_ACC_WIDTH-1:0] acc_re,
    input logic [MAC_LANES-1:0][ARRAY_ACC_WIDTH-1:0] acc_im,
    input logic [MAC_LANES-1:0][2*DIGIT_BITS-1:0] operand_a,
    input logic [MAC_LANES-1:0][2*DIGIT_BITS-1:0] operand_a_copy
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

  // every kept copy of the digits of an a operand equals its original
  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_lane
    operand_a_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) operand_a_copy[lane] == operand_a[lane]);
  end

endmodule

bind hmp_adapt_mac hmp_adapt_mac_chk u_adapt_mac_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(mac.enable),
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
    })
);
