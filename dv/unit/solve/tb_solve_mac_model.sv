module tb_solve_mac_model (
    input logic clk,
    input logic rst_n,
    hmp_mac_if.array mac
);

  import hmp_pkg::*;

  localparam int unsigned DELAY = MAC_LATENCY - 1;

  logic signed [ACC_WIDTH-1:0] acc_re_q[MAC_LANES];
  logic signed [ACC_WIDTH-1:0] acc_im_q[MAC_LANES];
  logic signed [ACC_WIDTH-1:0] view_re_q[DELAY][MAC_LANES];
  logic signed [ACC_WIDTH-1:0] view_im_q[DELAY][MAC_LANES];
  logic [MAC_LATENCY-1:0] valid_q;

  // exact products and accumulation at the issue, shown MAC_LATENCY cycles after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int lane = 0; lane < MAC_LANES; lane++) begin
        acc_re_q[lane] <= '0;
        acc_im_q[lane] <= '0;
      end
    end else begin
      valid_q <= {valid_q[MAC_LATENCY-2:0], mac.enable};
      if (mac.enable) begin
        for (int lane = 0; lane < MAC_LANES; lane++) begin
          logic signed [ACC_WIDTH-1:0] ar;
          logic signed [ACC_WIDTH-1:0] ai;
          logic signed [ACC_WIDTH-1:0] br;
          logic signed [ACC_WIDTH-1:0] bi;
          logic signed [ACC_WIDTH-1:0] pr;
          logic signed [ACC_WIDTH-1:0] pi;
          ar = ACC_WIDTH'(signed'(mac.a_re[lane]));
          ai = ACC_WIDTH'(signed'(mac.a_im[lane]));
          br = ACC_WIDTH'(signed'(mac.b_re[lane]));
          bi = ACC_WIDTH'(signed'(mac.b_im[lane]));
          if (mac.op == MAC_MUL_CONJ) begin
            bi = -bi;
          end
          pr = ar * br - ai * bi;
          pi = ar * bi + ai * br;
          acc_re_q[lane] <= (mac.clear[lane] ? '0 : acc_re_q[lane]) + pr;
          acc_im_q[lane] <= (mac.clear[lane] ? '0 : acc_im_q[lane]) + pi;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      view_re_q[0][lane] <= acc_re_q[lane];
      view_im_q[0][lane] <= acc_im_q[lane];
      for (int stage = 1; stage < DELAY; stage++) begin
        view_re_q[stage][lane] <= view_re_q[stage-1][lane];
        view_im_q[stage][lane] <= view_im_q[stage-1][lane];
      end
    end
  end

  assign mac.acc_valid = valid_q[MAC_LATENCY-1];

  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      mac.acc_re[lane] = view_re_q[DELAY-1][lane];
      mac.acc_im[lane] = view_im_q[DELAY-1][lane];
    end
  end

  logic unused_c;
  assign unused_c = ^{mac.c_re, mac.c_im};

endmodule
