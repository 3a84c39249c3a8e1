module hmp_adapt_mac
  import hmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Per lane, the exponent e of the word that an issue adds to and the shift s by which its
    // product is rounded. A clear starts the accumulator at 2^(e - 1), half an LSB of the word.
    input logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] word_exponent,
    input logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] term_shift,

    hmp_mac_if.array mac
);

  // Every product a b is registered as two partial products, b times the signed upper half of a
  // and b times the unsigned lower half, because a whole product between two registers misses
  // the clock after placement. The sum stage adds the halves. The halves of a are recoded into
  // radix-4 Booth digits before the operand registers, so the product stage starts from the
  // digit selects and holds only the rows and their sum.
  localparam int unsigned LOW_WIDTH = ARRAY_WIDTH / 2;
  localparam int unsigned HIGH_WIDTH = ARRAY_WIDTH - LOW_WIDTH;
  localparam int unsigned HIGH_DIGITS = (HIGH_WIDTH + 1) / 2;
  localparam int unsigned LOW_DIGITS = (LOW_WIDTH + 2) / 2;
  localparam int unsigned ROW_WIDTH = ARRAY_WIDTH + 1;
  localparam int unsigned LOW_PRODUCT_WIDTH = ARRAY_WIDTH + LOW_WIDTH;
  localparam int unsigned HIGH_PRODUCT_WIDTH = ARRAY_WIDTH + HIGH_WIDTH;
  localparam int unsigned SUM_WIDTH = 2 * ARRAY_WIDTH + 1;
  localparam int unsigned SHIFTS = GRAM_ROUND_SHIFT + 1;
  localparam int unsigned ROUND_WIDTH = GRAM_ROUND_SHIFT + 1;

  typedef logic signed [ARRAY_WIDTH-1:0] operand_t;
  typedef logic signed [ROW_WIDTH-1:0] row_t;

  // one Booth digit, -2 to 2
  typedef struct packed {
    logic negative;
    logic two;
    logic one;
  } digit_t;

  typedef struct packed {
    digit_t [HIGH_DIGITS-1:0] high;
    digit_t [LOW_DIGITS-1:0]  low;
  } recoded_t;

  typedef logic signed [HIGH_PRODUCT_WIDTH-1:0] high_product_t;
  typedef logic signed [LOW_PRODUCT_WIDTH-1:0] low_product_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [ARRAY_ACC_WIDTH-1:0] acc_t;
  typedef logic [ROUND_WIDTH-1:0] round_t;
  typedef logic [EXPONENT_WIDTH-1:0] exponent_t;

  // stage flags
  logic operand_enable_q;
  logic [MAC_LANES-1:0] operand_clear_q;
  exponent_t operand_exponent_q[MAC_LANES];
  exponent_t operand_shift_q[MAC_LANES];
  logic product_enable_q;
  logic [MAC_LANES-1:0] product_clear_q;
  round_t product_round_q[MAC_LANES];
  exponent_t product_shift_q[MAC_LANES];
  logic sum_enable_q;
  logic [MAC_LANES-1:0] sum_clear_q;
  logic [SHIFTS-1:0] sum_shift_q[MAC_LANES];
  logic acc_clk;
  logic acc_valid_q;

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

  // The rounding constant of a term and, on a clear, the bias of its word are formed a stage
  // ahead of the sum, and the term's shift reaches the accumulate stage one-hot.
  always_ff @(posedge clk) begin
    operand_clear_q <= mac.clear;
    product_clear_q <= operand_clear_q;
    sum_clear_q <= product_clear_q;
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      operand_exponent_q[lane] <= word_exponent[lane];
      operand_shift_q[lane] <= term_shift[lane];
      product_round_q[lane] <= round_constant(
          operand_exponent_q[lane], operand_shift_q[lane], operand_clear_q[lane]
      );
      product_shift_q[lane] <= operand_shift_q[lane];
      sum_shift_q[lane] <= SHIFTS'(1) << product_shift_q[lane];
    end
  end

  // The accumulators hold between issues, so they run on a gated clock instead of an enable
  // multiplexer per flop.
  hmp_clock_gate u_acc_gate (
      .clk(clk),
      .enable(sum_enable_q),
      .gated_clk(acc_clk)
  );

  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_lane
    recoded_t a_re_recoded;
    recoded_t a_im_recoded;
    recoded_t a_re_digits_q;
    recoded_t a_im_digits_q;
    recoded_t a_re_digits_copy;
    recoded_t a_im_digits_copy;
    operand_t operand_b_re_q;
    operand_t operand_b_im_q;
    operand_t operand_x_re_q;
    operand_t operand_x_im_q;
    logic operand_negate_im_q;
    logic operand_negate_re_q;
    high_product_t high_product[4];
    low_product_t low_product[4];
    high_product_t high_product_q[4];
    low_product_t low_product_q[4];
    logic product_negate_im_q;
    logic product_negate_re_q;
    sum_t total_re;
    sum_t total_im;
    sum_t sum_re_q;
    sum_t sum_im_q;
    acc_t term_re;
    acc_t term_im;
    acc_t acc_re_q;
    acc_t acc_im_q;

    assign a_re_recoded = recode(mac.a_re[lane]);
    assign a_im_recoded = recode(mac.a_im[lane]);

    // operands, x is the second operand of the imaginary products (c for a correlation)
    always_ff @(posedge clk) begin
      a_re_digits_q  <= a_re_recoded;
      a_im_digits_q  <= a_im_recoded;
      operand_b_re_q <= mac.b_re[lane];
      operand_b_im_q <= mac.b_im[lane];
      if (mac.op == MAC_CORR) begin
        operand_x_re_q <= mac.c_re[lane];
        operand_x_im_q <= mac.c_im[lane];
      end else begin
        operand_x_re_q <= mac.b_im[lane];
        operand_x_im_q <= mac.b_re[lane];
      end
    end

    // The products with x read their own copy of the digits of a, because one register that
    // drives the four partial products of a misses the clock after placement.
    hmp_keep_reg #(
        .WIDTH(2 * $bits(recoded_t))
    ) u_a_copy (
        .clk(clk),
        .d  ({a_im_recoded, a_re_recoded}),
        .q  ({a_im_digits_copy, a_re_digits_copy})
    );

    // Every lane takes its own copy of the negate flags, because one flag register spread over
    // the four lanes misses the clock after placement.
    hmp_keep_reg #(
        .WIDTH(2)
    ) u_negate (
        .clk(clk),
        .d  ({mac.op == MAC_MUL_CONJ, mac.op == MAC_MUL}),
        .q  ({operand_negate_im_q, operand_negate_re_q})
    );

    // partial products of a_re b_re, a_im b_im, a_re x_re and a_im x_im
    assign high_product[0] = partial(operand_b_re_q, upper_digits(a_re_digits_q.high));
    assign high_product[1] = partial(operand_b_im_q, upper_digits(a_im_digits_q.high));
    assign high_product[2] = partial(operand_x_re_q, upper_digits(a_re_digits_copy.high));
    assign high_product[3] = partial(operand_x_im_q, upper_digits(a_im_digits_copy.high));
    assign low_product[0]  = LOW_PRODUCT_WIDTH'(partial(operand_b_re_q, a_re_digits_q.low));
    assign low_product[1]  = LOW_PRODUCT_WIDTH'(partial(operand_b_im_q, a_im_digits_q.low));
    assign low_product[2]  = LOW_PRODUCT_WIDTH'(partial(operand_x_re_q, a_re_digits_copy.low));
    assign low_product[3]  = LOW_PRODUCT_WIDTH'(partial(operand_x_im_q, a_im_digits_copy.low));

    // The product subtracted in a component is registered inverted, and the sum stage adds the
    // carries that complete its negation.
    always_ff @(posedge clk) begin
      high_product_q[0] <= high_product[0];
      high_product_q[1] <= high_product[1] ^ {HIGH_PRODUCT_WIDTH{operand_negate_re_q}};
      high_product_q[2] <= high_product[2] ^ {HIGH_PRODUCT_WIDTH{operand_negate_im_q}};
      high_product_q[3] <= high_product[3];
      low_product_q[0] <= low_product[0];
      low_product_q[1] <= low_product[1] ^ {LOW_PRODUCT_WIDTH{operand_negate_re_q}};
      low_product_q[2] <= low_product[2] ^ {LOW_PRODUCT_WIDTH{operand_negate_im_q}};
      low_product_q[3] <= low_product[3];
      product_negate_im_q <= operand_negate_im_q;
      product_negate_re_q <= operand_negate_re_q;
    end

    // real and imaginary sums of the partial products
    assign total_re = join_terms(
        high_product_q[0],
        low_product_q[0],
        high_product_q[1],
        low_product_q[1],
        product_negate_re_q,
        product_round_q[lane]
    );
    assign total_im = join_terms(
        high_product_q[3],
        low_product_q[3],
        high_product_q[2],
        low_product_q[2],
        product_negate_im_q,
        product_round_q[lane]
    );

    always_ff @(posedge clk) begin
      sum_re_q <= total_re;
      sum_im_q <= total_im;
    end

    // The imaginary term reads its own copy of the shift select, because one select register
    // spread over both accumulators misses the clock after placement.
    logic [SHIFTS-1:0] sum_shift_copy;

    hmp_keep_reg #(
        .WIDTH(SHIFTS)
    ) u_shift_copy (
        .clk(clk),
        .d  (SHIFTS'(1) << product_shift_q[lane]),
        .q  (sum_shift_copy)
    );

    // rounded terms
    assign term_re = shift_term(sum_re_q, sum_shift_q[lane]);
    assign term_im = shift_term(sum_im_q, sum_shift_copy);

    // A clear loads the term, whose sum already holds the bias. The clear selects after the
    // adders, because a select in front of the accumulator adders misses the clock after
    // placement.
    always_ff @(posedge acc_clk) begin
      if (sum_clear_q[lane]) begin
        acc_re_q <= term_re;
        acc_im_q <= term_im;
      end else begin
        acc_re_q <= acc_re_q + term_re;
        acc_im_q <= acc_im_q + term_im;
      end
    end

    assign mac.acc_re[lane] = acc_re_q;
    assign mac.acc_im[lane] = acc_im_q;
  end

  assign mac.acc_valid = acc_valid_q;

  // Booth digits of the signed upper half of a and of the unsigned lower half, each from its
  // bits 2k + 1, 2k and 2k - 1, with a zero below the half
  function automatic recoded_t recode(operand_t value);
    recoded_t recoded;
    logic [2*HIGH_DIGITS:0] high_bits;
    logic [2*LOW_DIGITS:0] low_bits;
    high_bits = {value[ARRAY_WIDTH-1:LOW_WIDTH], 1'b0};
    low_bits  = {(2 * LOW_DIGITS + 1 - LOW_WIDTH - 1)'(0), value[LOW_WIDTH-1:0], 1'b0};
    for (int k = 0; k < HIGH_DIGITS; k++) begin
      recoded.high[k] = digit(high_bits[2*k+:3]);
    end
    for (int k = 0; k < LOW_DIGITS; k++) begin
      recoded.low[k] = digit(low_bits[2*k+:3]);
    end
    return recoded;
  endfunction

  function automatic digit_t digit(logic [2:0] triple);
    digit_t value;
    value.negative = triple[2];
    value.one = triple[1] ^ triple[0];
    value.two = (triple == 3'b100) || (triple == 3'b011);
    return value;
  endfunction

  // the upper digits with zero digits above them, so one sum serves both halves
  function automatic digit_t [LOW_DIGITS-1:0] upper_digits(digit_t [HIGH_DIGITS-1:0] digits);
    return {{(LOW_DIGITS - HIGH_DIGITS) {digit_t'(0)}}, digits};
  endfunction

  // A digit row is the operand, twice the operand or zero, inverted when the digit is
  // negative, and the carry that completes its negation enters at the row's weight.
  function automatic high_product_t partial(operand_t multiplicand,
                                            digit_t [LOW_DIGITS-1:0] digits);
    high_product_t sum;
    row_t row;
    sum = '0;
    for (int k = 0; k < LOW_DIGITS; k++) begin
      row = digits[k].one ? row_t'(multiplicand) : digits[k].two ? row_t'(multiplicand) <<< 1 : '0;
      row = digits[k].negative ? ~row : row;
      sum = sum + (HIGH_PRODUCT_WIDTH'(row) <<< (2 * k)) +
          (HIGH_PRODUCT_WIDTH'(digits[k].negative) << (2 * k));
    end
    return sum;
  endfunction

  // One multi-operand sum of the first product and the second, inverted or not, and the rounding
  // constant. An inverted product is completed to its negation by one carry into each of its
  // partial products.
  function automatic sum_t join_terms(high_product_t first_high, low_product_t first_low,
                                      high_product_t second_high, low_product_t second_low,
                                      logic negate, round_t round);
    sum_t carries;
    carries = negate ? (sum_t'(1) <<< LOW_WIDTH) + sum_t'(1) : sum_t'(0);
    return (sum_t'(first_high) <<< LOW_WIDTH) + sum_t'(first_low) +
        (sum_t'(second_high) <<< LOW_WIDTH) + sum_t'(second_low) + carries + sum_t'(round);
  endfunction

  // A term is rounded half up by s bits, 2^(s - 1) before the shift. A clear adds the bias
  // 2^(e - 1) of its word as 2^(e - 1 + s) before the shift, so the accumulators need no adder
  // of their own for it.
  function automatic round_t round_constant(exponent_t exponent, exponent_t shift, logic clear);
    round_t constant;
    constant = '0;
    if (shift != '0) begin
      constant = round_t'(1) << (shift - 1'b1);
    end
    if (clear && (exponent != '0)) begin
      constant = constant + (round_t'(1) << (exponent + shift - 1'b1));
    end
    return constant;
  endfunction

  // arithmetic shift of a sum by its one-hot rounding shift
  function automatic acc_t shift_term(sum_t sum, logic [SHIFTS-1:0] select);
    acc_t term;
    acc_t shifted;
    term = '0;
    for (int shift = 0; shift < SHIFTS; shift++) begin
      shifted = acc_t'(sum) >>> shift;
      term = term | ({ARRAY_ACC_WIDTH{select[shift]}} & shifted);
    end
    return term;
  endfunction

endmodule
