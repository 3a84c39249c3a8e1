module hmp_cfr_scale
  import hmp_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 1,
    parameter int unsigned PAYLOAD_WIDTH = 1,
    localparam int unsigned POWER_BITS = 2 * SAMPLE_WIDTH,
    localparam int unsigned LATENCY = 6
) (
    input logic clk,
    input logic rst_n,

    input logic in_peak,
    input iq_t in_sample,
    input logic [POWER_BITS-1:0] in_power,
    input logic [THRESH_WIDTH-1:0] in_thresh,
    input logic [TAG_WIDTH-1:0] in_tag,
    input logic [PAYLOAD_WIDTH-1:0] in_payload,

    output logic out_peak,
    output iq_t out_sample,
    output iq_t out_clip,
    output logic [TAG_WIDTH-1:0] out_tag,
    output logic [PAYLOAD_WIDTH-1:0] out_payload
);

  localparam int unsigned SHIFT_WIDTH = 4;
  localparam int unsigned INDEX_WIDTH = $clog2(hmp_coef_pkg::RSQRT_ENTRIES);
  localparam int unsigned SEED_WIDTH = hmp_coef_pkg::RSQRT_WIDTH;
  localparam int unsigned SQUARE_WIDTH = 2 * SEED_WIDTH;
  localparam int unsigned MANTISSA_WIDTH = 14;
  localparam int unsigned TERM_SHIFT = 14;
  localparam int unsigned TERM_WIDTH = 17;
  localparam int unsigned FACTOR_WIDTH = 18;
  localparam int unsigned ROOT_SHIFT = 9;
  localparam int unsigned ROOT_WIDTH = 17;
  localparam int unsigned SCALED_WIDTH = THRESH_WIDTH + ROOT_WIDTH;
  localparam int unsigned SCALE_WIDTH = 16;
  localparam int unsigned PRODUCT_WIDTH = SAMPLE_WIDTH + SCALE_WIDTH + 1;
  localparam int unsigned CLIP_SHIFT = 16;
  localparam logic [FACTOR_WIDTH-1:0] THREE = FACTOR_WIDTH'(3 * 65536);
  localparam logic [SCALE_WIDTH-1:0] SCALE_MAX = '1;

  // control and pass-through lines
  logic [LATENCY-1:0] peak_pipe;
  logic [TAG_WIDTH-1:0] tag_pipe[LATENCY];
  logic [PAYLOAD_WIDTH-1:0] payload_pipe[LATENCY];
  iq_t sample_pipe[LATENCY];
  logic [THRESH_WIDTH-1:0] thresh_pipe[LATENCY];
  logic [SHIFT_WIDTH-1:0] shift_pipe[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_pipe <= '0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        tag_pipe[stage] <= '0;
      end
    end else begin
      peak_pipe   <= {peak_pipe[LATENCY-2:0], in_peak};
      tag_pipe[0] <= in_tag;
      for (int stage = 1; stage < LATENCY; stage++) begin
        tag_pipe[stage] <= tag_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    payload_pipe[0] <= in_payload;
    sample_pipe[0]  <= in_sample;
    thresh_pipe[0]  <= in_thresh;
    for (int stage = 1; stage < LATENCY; stage++) begin
      payload_pipe[stage] <= payload_pipe[stage-1];
      sample_pipe[stage]  <= sample_pipe[stage-1];
      thresh_pipe[stage]  <= thresh_pipe[stage-1];
      shift_pipe[stage]   <= shift_pipe[stage-1];
    end
  end

  // stage 1: normalize to [2^30, 2^32), then the seed and its square
  logic [SHIFT_WIDTH-1:0] shift_next;
  logic [POWER_BITS-1:0] norm_full;
  logic [MANTISSA_WIDTH-1:0] norm;

  always_comb begin
    shift_next = SHIFT_WIDTH'(15);
    for (int pair = 0; pair < POWER_BITS / 2; pair++) begin
      if (in_power[2*pair+:2] != 2'b00) begin
        shift_next = SHIFT_WIDTH'(15 - pair);
      end
    end
  end

  assign norm_full = in_power << {shift_next, 1'b0};
  assign norm = MANTISSA_WIDTH'(norm_full >> (POWER_BITS - MANTISSA_WIDTH));

  // seed squares, folded from the seed table at elaboration
  localparam int unsigned SEEDS = hmp_coef_pkg::RSQRT_ENTRIES;

  typedef logic [SQUARE_WIDTH-1:0] square_table_t[SEEDS];

  function automatic square_table_t seed_squares();
    for (int index = 0; index < SEEDS; index++) begin
      seed_squares[index] = SQUARE_WIDTH'(hmp_coef_pkg::RSQRT_SEED[index]) *
          SQUARE_WIDTH'(hmp_coef_pkg::RSQRT_SEED[index]);
    end
  endfunction

  localparam square_table_t SEED_SQUARE = seed_squares();

  logic [INDEX_WIDTH-1:0] seed_index;
  logic [SEED_WIDTH-1:0] seed;
  logic [SQUARE_WIDTH-1:0] seed_square;
  logic [MANTISSA_WIDTH-1:0] mantissa;

  assign seed_index = norm[MANTISSA_WIDTH-1-:INDEX_WIDTH];

  always_ff @(posedge clk) begin
    shift_pipe[0] <= shift_next;
    seed <= hmp_coef_pkg::RSQRT_SEED[seed_index];
    seed_square <= SEED_SQUARE[seed_index];
    mantissa <= norm;
  end

  // stages 2 and 3: one newton step
  logic [FACTOR_WIDTH-1:0] factor;
  logic [SEED_WIDTH-1:0] seed_3;
  logic [MANTISSA_WIDTH+SQUARE_WIDTH-1:0] error_product;
  logic [TERM_WIDTH-1:0] error_term;

  assign error_product = mantissa * seed_square;
  assign error_term = TERM_WIDTH'(error_product >> TERM_SHIFT);

  always_ff @(posedge clk) begin
    factor <= THREE - FACTOR_WIDTH'(error_term);
    seed_3 <= seed;
  end

  logic [ROOT_WIDTH-1:0] root;
  logic [SEED_WIDTH+FACTOR_WIDTH-1:0] root_product;

  assign root_product = seed_3 * factor;

  always_ff @(posedge clk) begin
    root <= ROOT_WIDTH'(root_product >> ROOT_SHIFT);
  end

  // stages 4 and 5: scale q with its clamp
  logic [SCALED_WIDTH-1:0] scaled;
  logic [ SCALE_WIDTH-1:0] scale;
  logic [SCALED_WIDTH-1:0] scaled_shifted;

  always_ff @(posedge clk) begin
    scaled <= thresh_pipe[2] * root;
  end

  assign scaled_shifted = scaled >> (5'd16 - {1'b0, shift_pipe[3]});

  always_ff @(posedge clk) begin
    scale <= (scaled_shifted > SCALED_WIDTH'(SCALE_MAX)) ? SCALE_MAX : scaled_shifted[SCALE_WIDTH-1:0];
  end

  // stage 6: clip value, |clip| never exceeds |x|, so the rounded value fits a sample
  logic signed [PRODUCT_WIDTH-1:0] product_i;
  logic signed [PRODUCT_WIDTH-1:0] product_q;

  assign product_i = sample_pipe[4].i * $signed({1'b0, scale});
  assign product_q = sample_pipe[4].q * $signed({1'b0, scale});

  always_ff @(posedge clk) begin
    out_clip.i <= SAMPLE_WIDTH'((product_i + PRODUCT_WIDTH'(1 << (CLIP_SHIFT - 1))) >>> CLIP_SHIFT);
    out_clip.q <= SAMPLE_WIDTH'((product_q + PRODUCT_WIDTH'(1 << (CLIP_SHIFT - 1))) >>> CLIP_SHIFT);
  end

  assign out_peak = peak_pipe[LATENCY-1];
  assign out_tag = tag_pipe[LATENCY-1];
  assign out_payload = payload_pipe[LATENCY-1];
  assign out_sample = sample_pipe[LATENCY-1];

endmodule
