module hmp_solve_path
  import hmp_pkg::*;
  import hmp_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [ 4:0] lambda,
    input logic [15:0] mu,

    // slot tags, given in the cycle of the matching read
    input logic a_slot,
    input logic a_capture,
    input product_t b_slot,
    input logic [GRAM_DATA_WIDTH-1:0] rdata,

    hmp_mac_if.client mac,

    // reciprocal products
    input logic recip_issue,
    input logic [MAC_LANES-1:0][MAC_WIDTH-2:0] recip_left,
    input logic [MAC_LANES-1:0][MAC_WIDTH-2:0] recip_right,
    output logic [MAC_LANES-1:0][ACC_WIDTH-1:0] recip_product,

    // normalization of a pivot through the result shifter
    input logic norm_valid,
    input logic signed [WIDE_WIDTH-1:0] norm_value,
    input logic signed [SHIFT_WIDTH-1:0] norm_shift,

    output logic [MANT_WIDTH-1:0] reference,
    output logic pivot_valid,
    output logic signed [WIDE_WIDTH-1:0] pivot_value,
    output logic result_valid,
    output post_t result_post,
    output logic [GRAM_DATA_WIDTH-1:0] result_wdata,
    output logic [LENGTH_WIDTH-1:0] result_length,
    output logic result_unfit
);

  localparam int unsigned SUM_WIDTH = ACC_WIDTH + 1;
  localparam int unsigned LOW_WIDTH = 32;
  localparam int unsigned HIGH_WIDTH = WIDE_WIDTH - LOW_WIDTH;
  localparam logic signed [MANT_WIDTH-1:0] ONE = MANT_WIDTH'(1) << MANT_FRAC;
  localparam logic signed [MANT_WIDTH-1:0] UNIT15 = MANT_WIDTH'(1) << MU_FRAC;

  typedef logic signed [FIELD_WIDTH-1:0] field_t;
  typedef logic signed [MANT_WIDTH-1:0] mant_t;
  typedef logic signed [WIDE_WIDTH-1:0] wide_t;

  // read tags
  logic [RAM_READ_LATENCY-1:0] a_slot_q;
  logic [RAM_READ_LATENCY-1:0] a_capture_q;
  product_t b_slot_q[RAM_READ_LATENCY];
  logic a_clk;
  logic reference_clk;
  logic [GRAM_DATA_WIDTH-1:0] a_raw_q;

  // operand stage
  field_t a_re_field;
  field_t a_im_field;
  logic [WINDOW_WIDTH-1:0] window;
  mant_t a_re;
  mant_t a_im;
  mant_t b_re;
  mant_t b_im;
  mant_t loaded;
  issue_t issue_q;
  mant_t issue_a_re_q;
  mant_t issue_a_im_q;
  mant_t issue_b_re_q;
  mant_t issue_b_im_q;
  tag_t mac_tag_q[MAC_LATENCY];

  // combine
  logic combine1_valid_q;
  logic combine1_norm_q;
  post_t norm_post;
  post_t combine1_post_q;
  logic signed [SUM_WIDTH-1:0] middle_q[2];
  wide_t outer_q[2];
  logic combine2_valid_q;
  post_t combine2_post_q;
  logic combine2_left_q;
  logic [SHIFT_WIDTH-1:0] combine2_amount_q;
  wide_t value_q[2];

  // result shift
  logic shift_valid_q;
  post_t shift_post_q;
  wide_t shifted_q[2];
  logic [1:0] overflow_q;
  field_t saturated[2];
  logic [1:0] fits;

  // saturated result
  logic result_valid_q;
  post_t result_post_q;
  field_t result_field_q[2];
  logic result_unfit_q;
  logic [LENGTH_WIDTH-1:0] result_lengths[2];

  always_ff @(posedge clk) begin
    b_slot_q[0] <= b_slot;
    for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
      b_slot_q[stage] <= b_slot_q[stage-1];
    end
    if (!rst_n || flush) begin
      a_slot_q <= '0;
      a_capture_q <= '0;
      for (int stage = 0; stage < RAM_READ_LATENCY; stage++) begin
        b_slot_q[stage].valid <= 1'b0;
      end
    end else begin
      a_slot_q <= {a_slot_q[RAM_READ_LATENCY-2:0], a_slot};
      a_capture_q <= {a_capture_q[RAM_READ_LATENCY-2:0], a_slot && a_capture};
    end
  end

  // operand a and the plain diagonal of the pivot, held on gated clocks
  hmp_clock_gate u_a_gate (
      .clk(clk),
      .enable(a_slot_q[RAM_READ_LATENCY-1]),
      .gated_clk(a_clk)
  );

  hmp_clock_gate u_reference_gate (
      .clk(clk),
      .enable(a_capture_q[RAM_READ_LATENCY-1]),
      .gated_clk(reference_clk)
  );

  always_ff @(posedge a_clk) begin
    a_raw_q <= rdata;
  end

  always_ff @(posedge reference_clk) begin
    reference <= rdata[FIELD_WIDTH+:MANT_WIDTH];
  end

  // operand a
  always_comb begin
    a_re_field = a_raw_q[0+:FIELD_WIDTH];
    a_im_field = a_raw_q[FIELD_WIDTH+:FIELD_WIDTH];
    case (b_slot_q[RAM_READ_LATENCY-1].a_field)
      A_REAL_I: a_im_field = '0;
      A_REAL_Q: begin
        a_re_field = a_raw_q[FIELD_WIDTH+:FIELD_WIDTH];
        a_im_field = '0;
      end
      A_COEF: begin
        a_re_field = FIELD_WIDTH'(signed'(a_raw_q[0+:COEF_FIELD_WIDTH]));
        a_im_field = FIELD_WIDTH'(signed'(a_raw_q[COEF_FIELD_WIDTH+:COEF_FIELD_WIDTH]));
      end
      default:  ;
    endcase
  end

  always_comb begin
    logic [WINDOW_WIDTH-1:0] re_window;
    logic [WINDOW_WIDTH-1:0] im_window;
    re_window = window_of(length_of(a_re_field));
    im_window = window_of(length_of(a_im_field));
    window = b_slot_q[RAM_READ_LATENCY-1].window;
    if (b_slot_q[RAM_READ_LATENCY-1].auto_window) begin
      window = (re_window > im_window) ? re_window : im_window;
    end
  end

  assign a_re = MANT_WIDTH'(a_re_field >>> window);
  assign a_im = MANT_WIDTH'(a_im_field >>> window);

  // operand b
  assign loaded = ONE + ((lambda <= 5'(MANT_FRAC)) ? (MANT_WIDTH'(1) << (MANT_FRAC - 32'(lambda))) : '0);

  always_comb begin
    b_re = rdata[0+:MANT_WIDTH];
    b_im = rdata[FIELD_WIDTH+:MANT_WIDTH];
    case (b_slot_q[RAM_READ_LATENCY-1].b_source)
      B_REAL_Q: begin
        b_re = rdata[FIELD_WIDTH+:MANT_WIDTH];
        b_im = '0;
      end
      B_ONE: begin
        b_re = ONE;
        b_im = '0;
      end
      B_LOADED: begin
        b_re = loaded;
        b_im = ONE;
      end
      B_MU: begin
        b_re = MANT_WIDTH'(mu);
        b_im = '0;
      end
      B_UNIT15: begin
        b_re = UNIT15;
        b_im = '0;
      end
      default: ;
    endcase
    if (b_slot_q[RAM_READ_LATENCY-1].negate) begin
      b_re = -b_re;
      b_im = -b_im;
    end
  end

  always_ff @(posedge clk) begin
    issue_q.first <= b_slot_q[RAM_READ_LATENCY-1].first;
    issue_q.last <= b_slot_q[RAM_READ_LATENCY-1].last;
    issue_q.op <= b_slot_q[RAM_READ_LATENCY-1].op;
    issue_q.post <= b_slot_q[RAM_READ_LATENCY-1].post;
    issue_q.post.shift <= b_slot_q[RAM_READ_LATENCY-1].post.shift - SHIFT_WIDTH'(window);
    if (!rst_n || flush) begin
      issue_q.valid <= 1'b0;
    end else begin
      issue_q.valid <= b_slot_q[RAM_READ_LATENCY-1].valid;
    end
  end

  always_ff @(posedge clk) begin
    issue_a_re_q <= a_re;
    issue_a_im_q <= a_im;
    issue_b_re_q <= b_re;
    issue_b_im_q <= b_im;
  end

  // Lane l multiplies piece l of the operand pairs, high-high, high-low, low-high and
  // low-low, and accumulates it over the group. The low pieces are unsigned.
  assign mac.enable = issue_q.valid || recip_issue;
  assign mac.op = recip_issue ? MAC_MUL : issue_q.op;
  assign mac.clear = {MAC_LANES{issue_q.first || recip_issue}};

  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      mac.a_re[lane] = (lane < 2) ? MAC_WIDTH'(signed'(issue_a_re_q[MANT_WIDTH-1:PIECE_WIDTH]))
                                  : MAC_WIDTH'({1'b0, issue_a_re_q[PIECE_WIDTH-1:0]});
      mac.a_im[lane] = (lane < 2) ? MAC_WIDTH'(signed'(issue_a_im_q[MANT_WIDTH-1:PIECE_WIDTH]))
                                  : MAC_WIDTH'({1'b0, issue_a_im_q[PIECE_WIDTH-1:0]});
      mac.b_re[lane] = (lane % 2 == 0) ? MAC_WIDTH'(signed'(issue_b_re_q[MANT_WIDTH-1:PIECE_WIDTH]))
                                       : MAC_WIDTH'({1'b0, issue_b_re_q[PIECE_WIDTH-1:0]});
      mac.b_im[lane] = (lane % 2 == 0) ? MAC_WIDTH'(signed'(issue_b_im_q[MANT_WIDTH-1:PIECE_WIDTH]))
                                       : MAC_WIDTH'({1'b0, issue_b_im_q[PIECE_WIDTH-1:0]});
      mac.c_re[lane] = '0;
      mac.c_im[lane] = '0;
      // the reciprocal issues only in its own step, when no group is in flight
      if (recip_issue) begin
        mac.a_re[lane] = MAC_WIDTH'(recip_left[lane]);
        mac.a_im[lane] = '0;
        mac.b_re[lane] = MAC_WIDTH'(recip_right[lane]);
      end
      recip_product[lane] = mac.acc_re[lane];
    end
  end

  always_ff @(posedge clk) begin
    mac_tag_q[0].last <= issue_q.last;
    mac_tag_q[0].post <= issue_q.post;
    for (int stage = 1; stage < MAC_LATENCY; stage++) begin
      mac_tag_q[stage] <= mac_tag_q[stage-1];
    end
    if (!rst_n || flush) begin
      for (int stage = 0; stage < MAC_LATENCY; stage++) begin
        mac_tag_q[stage].valid <= 1'b0;
      end
    end else begin
      mac_tag_q[0].valid <= issue_q.valid;
    end
  end

  // combine the lanes, acc0 2^32 + (acc1 + acc2) 2^16 + acc3, in two stages
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      combine1_valid_q <= 1'b0;
      combine1_norm_q  <= 1'b0;
      combine2_valid_q <= 1'b0;
    end else begin
      combine1_valid_q <= mac_tag_q[MAC_LATENCY-1].valid && mac_tag_q[MAC_LATENCY-1].last;
      combine1_norm_q  <= norm_valid;
      combine2_valid_q <= combine1_valid_q || combine1_norm_q;
    end
  end

  // A pivot to normalize enters in place of the lane sums. The solve asks for it only when no
  // group is in flight, and the shifter then sees registered operands alone.
  always_comb begin
    norm_post = '0;
    norm_post.shift = norm_shift;
    norm_post.width = WIDTH_MATRIX;
    norm_post.floor = 1'b1;
    norm_post.dest = DEST_NORM;
  end

  always_ff @(posedge clk) begin
    logic signed [ACC_WIDTH-1:0] lane_sum[2][MAC_LANES];
    logic signed [ACC_WIDTH-1:0] outer_high;
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      lane_sum[0][lane] = mac.acc_re[lane];
      lane_sum[1][lane] = mac.acc_im[lane];
    end
    combine1_post_q <= norm_valid ? norm_post : mac_tag_q[MAC_LATENCY-1].post;
    for (int part = 0; part < 2; part++) begin
      outer_high = lane_sum[part][0] + ACC_WIDTH'(signed'(lane_sum[part][3][ACC_WIDTH-1:LOW_WIDTH]));
      if (norm_valid) begin
        middle_q[part] <= '0;
        outer_q[part]  <= (part == 0) ? norm_value : '0;
      end else begin
        middle_q[part] <= SUM_WIDTH'(lane_sum[part][1]) + SUM_WIDTH'(lane_sum[part][2]);
        outer_q[part]  <= {HIGH_WIDTH'(outer_high), lane_sum[part][3][LOW_WIDTH-1:0]};
      end
    end

    combine2_post_q <= combine1_post_q;
    combine2_left_q <= $signed(combine1_post_q.shift) <= 0;
    if ($signed(combine1_post_q.shift) > 0) begin
      combine2_amount_q <= combine1_post_q.shift - SHIFT_WIDTH'(1);
    end else begin
      combine2_amount_q <= SHIFT_WIDTH'(1) - combine1_post_q.shift;
    end
    for (int part = 0; part < 2; part++) begin
      value_q[part] <= outer_q[part] + (WIDE_WIDTH'(middle_q[part]) <<< PIECE_WIDTH);
    end
  end

  logic unused_acc_valid;
  assign unused_acc_valid = mac.acc_valid;

  // pivots leave here, every other result goes through the shifter
  assign pivot_valid = combine2_valid_q && (combine2_post_q.dest == DEST_PIVOT);
  assign pivot_value = value_q[0];

  // shift right by k - 1, or left by 1 - k, ahead of the rounding step
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shift_valid_q <= 1'b0;
    end else begin
      shift_valid_q <= combine2_valid_q && (combine2_post_q.dest != DEST_PIVOT);
    end
  end

  // A left shift overflows when a bit that it moves into the sign differs from the sign, so
  // the flag is taken from a mask of the top bits instead of shifting the value back.
  function automatic logic left_overflow(wide_t value, logic [SHIFT_WIDTH-1:0] amount);
    logic [WIDE_WIDTH-2:0] differs;
    logic [WIDE_WIDTH-2:0] moved;
    differs = value[WIDE_WIDTH-2:0] ^ {(WIDE_WIDTH - 1) {value[WIDE_WIDTH-1]}};
    moved   = ~({(WIDE_WIDTH - 1) {1'b1}} >> amount);
    return (amount >= SHIFT_WIDTH'(WIDE_WIDTH)) ? (value != '0) : |(differs & moved);
  endfunction

  always_ff @(posedge clk) begin
    shift_post_q <= combine2_post_q;
    for (int part = 0; part < 2; part++) begin
      if (!combine2_left_q) begin
        shifted_q[part]  <= value_q[part] >>> combine2_amount_q;
        overflow_q[part] <= 1'b0;
      end else begin
        shifted_q[part]  <= value_q[part] <<< combine2_amount_q;
        overflow_q[part] <= left_overflow(value_q[part], combine2_amount_q);
      end
    end
  end

  // round half up or floor, then saturate to the field
  for (genvar part = 0; part < 2; part++) begin : g_result
    logic [FIELD_WIDTH-1:0] rounded;
    logic signed [WIDE_WIDTH-1:0] limit;
    logic bias;
    logic range_fits;

    assign bias = !shift_post_q.floor;
    assign rounded = shifted_q[part][FIELD_WIDTH:1] + FIELD_WIDTH'(bias && shifted_q[part][0]);

    // The range is decided from the shifted value and the bias, not from the rounded sum,
    // so the compare does not wait for the carry of the wide add. Out of range, the sign of
    // the rounded value is that of the shifted value.
    always_comb begin
      case (shift_post_q.width)
        WIDTH_VECTOR: begin
          limit = WIDE_WIDTH'(1) <<< (FIELD_WIDTH - 1);
          range_fits = rounded_fits(shifted_q[part], bias, FIELD_WIDTH);
        end
        WIDTH_COEF: begin
          limit = WIDE_WIDTH'(1) <<< (COEF_FIELD_WIDTH - 1);
          range_fits = rounded_fits(shifted_q[part], bias, COEF_FIELD_WIDTH);
        end
        default: begin
          limit = WIDE_WIDTH'(1) <<< (MANT_WIDTH - 1);
          range_fits = rounded_fits(shifted_q[part], bias, MANT_WIDTH);
        end
      endcase
      fits[part] = !overflow_q[part] && range_fits;
      if (fits[part]) begin
        saturated[part] = rounded;
      end else if (shifted_q[part][WIDE_WIDTH-1]) begin
        saturated[part] = FIELD_WIDTH'(-limit);
      end else begin
        saturated[part] = FIELD_WIDTH'(limit - 1);
      end
    end
  end

  // (value + bias) >>> 1 fits width bits when the bits from width up are a sign extension,
  // or with a carry out of the low bits, when the bits above width are all ones
  function automatic logic rounded_fits(wide_t value, logic bias, int width);
    logic low_ones;
    logic high_equal;
    logic high_ones;
    low_ones   = 1'b1;
    high_equal = 1'b1;
    high_ones  = 1'b1;
    for (int bit_index = 0; bit_index < WIDE_WIDTH; bit_index++) begin
      if (bit_index < width) begin
        low_ones = low_ones && value[bit_index];
      end else begin
        high_equal = high_equal && (value[bit_index] == value[WIDE_WIDTH-1]);
      end
      if (bit_index > width) begin
        high_ones = high_ones && value[bit_index];
      end
    end
    return (bias && low_ones) ? high_ones : high_equal;
  endfunction

  // The saturated value is registered before its length and range flag are used, because
  // the rounding add, the range compare and the length tracking do not fit one clock.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= shift_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    result_post_q  <= shift_post_q;
    result_field_q <= saturated;
    result_unfit_q <= (shift_post_q.width == WIDTH_COEF) && !(&fits);
  end

  assign result_lengths[0] = length_of(result_field_q[0]);
  assign result_lengths[1] = length_of(result_field_q[1]);

  assign result_unfit = result_unfit_q;
  assign result_valid = result_valid_q;
  assign result_post = result_post_q;
  assign result_length = (result_lengths[0] > result_lengths[1]) ? result_lengths[0] : result_lengths[1];

  always_comb begin
    if (result_post_q.width == WIDTH_COEF) begin
      result_wdata = {
        COEF_FIELD_WIDTH'(0),
        result_field_q[1][COEF_FIELD_WIDTH-1:0],
        result_field_q[0][COEF_FIELD_WIDTH-1:0]
      };
    end else begin
      result_wdata = {result_field_q[1], result_field_q[0]};
    end
  end

endmodule
