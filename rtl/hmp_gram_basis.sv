module hmp_gram_basis
  import hmp_pkg::*;
#(
    parameter int unsigned MEM_DEPTH = 4,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned SHIFT_WIDTH = 6,
    localparam int unsigned PAIRS = SLOTS / 2,
    localparam int unsigned SAMPLE_SELECT_WIDTH = $clog2(MEM_DEPTH + 1),
    localparam int unsigned POWER_SELECT_WIDTH = $clog2(POWERS),
    localparam int unsigned PRODUCT_WIDTH = SAMPLE_WIDTH + BASIS_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // observation words from the capture ram
    input logic early_arrival,
    input logic late_arrival,
    input logic [CAP_DATA_WIDTH-1:0] ram_word,

    // scale of the magnitude and the powers
    input logic [4:0] norm_shift,
    input logic [POWERS-1:0][SHIFT_WIDTH-1:0] power_shift,
    input logic inject,
    input logic [SAMPLE_WIDTH-1:0] inject_peak,

    // window sample of every pair, power of every slot
    input logic [PAIRS-1:0][SAMPLE_SELECT_WIDTH-1:0] pair_sample_y,
    input logic [SLOTS-1:0][SAMPLE_SELECT_WIDTH-1:0] slot_sample_rho,
    input logic [SLOTS-1:0][ POWER_SELECT_WIDTH-1:0] slot_power,

    output logic [SAMPLE_WIDTH-1:0] magnitude,
    output logic signed [SLOTS-1:0][PRODUCT_WIDTH-1:0] slot_product,
    output logic signed [SLOTS-1:0][BASIS_WIDTH-1:0] basis_re,
    output logic signed [SLOTS-1:0][BASIS_WIDTH-1:0] basis_im
);

  localparam int unsigned RHO_WIDTH = BASIS_WIDTH - 1;
  localparam int unsigned OPERAND_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned RHO_PRODUCT_WIDTH = 2 * RHO_WIDTH;
  localparam int unsigned RHO_FRAC = RHO_WIDTH;
  localparam int unsigned ROUND_WIDTH = PRODUCT_WIDTH + 1;
  localparam int unsigned DIGITS = RHO_WIDTH / 2 + 1;
  localparam int unsigned ROW_WIDTH = OPERAND_WIDTH + 1;
  localparam int unsigned TERMS = DIGITS + 1;
  localparam int unsigned LOW_WIDTH = 20;
  localparam int unsigned HIGH_WIDTH = ROUND_WIDTH - LOW_WIDTH;
  localparam int unsigned CHAIN_POWERS = POWERS - 1;
  localparam logic [RHO_WIDTH-1:0] RHO_UNITY = RHO_WIDTH'(1) << (RHO_WIDTH - 1);
  localparam logic signed [BASIS_WIDTH-1:0] BASIS_MAX = BASIS_WIDTH'((1 << (BASIS_WIDTH - 1)) - 1);

  typedef logic [RHO_WIDTH-1:0] rho_t;
  typedef logic [RHO_WIDTH:0] rho_high_t;
  typedef logic signed [BASIS_WIDTH-1:0] basis_t;
  typedef logic signed [OPERAND_WIDTH-1:0] operand_t;
  typedef logic signed [ROW_WIDTH-1:0] row_t;
  typedef logic signed [ROUND_WIDTH-1:0] sum_t;
  typedef logic [ROUND_WIDTH-1:0] term_t;
  typedef logic [HIGH_WIDTH-1:0] high_t;
  typedef logic [LOW_WIDTH:0] low_t;

  // one Booth digit, -2 to 2
  typedef struct packed {
    logic negative;
    logic two;
    logic one;
  } digit_t;

  localparam term_t SIGN_CONSTANT = sign_constant();
  localparam term_t ROUND_LOW = (term_t'(1) << ROW_WIDTH) - term_t'(1);

  if (2 * (DIGITS - 1) != ROW_WIDTH) begin : g_layout_check
    $error("hmp_gram_basis: the last Booth row must start where the first row ends");
  end

  iq_t early_q;
  iq_t early_high_q;
  iq_t late_q;
  iq_t late_high_q;
  iq_t late_delay_q;
  logic [SAMPLE_WIDTH-1:0] root;
  logic [RHO_WIDTH-1:0] root_scaled;

  rho_t unit_q[7];
  rho_t square_q[5];
  rho_t cube_q[3];
  rho_t fourth_q;
  logic [RHO_PRODUCT_WIDTH-1:0] square_full;
  logic [RHO_PRODUCT_WIDTH-1:0] cube_full;
  logic [RHO_PRODUCT_WIDTH-1:0] fourth_full;
  rho_high_t square_high_q;
  rho_high_t cube_high_q;
  rho_high_t fourth_high_q;

  iq_t y_window[MEM_DEPTH];
  rho_t power_now[CHAIN_POWERS];

  operand_t operand_re_next[PAIRS];
  operand_t operand_im_next[PAIRS];
  operand_t operand_re_q[PAIRS];
  operand_t operand_im_q[PAIRS];
  operand_t operand_re_copy_q[PAIRS];
  operand_t operand_im_copy_q[PAIRS];
  rho_t rho_next[SLOTS];
  rho_t rho_delay_q[SLOTS][MEM_DEPTH+1];
  rho_t rho_copy_q[SLOTS];
  logic operand_inject_q;
  low_t low_re_q[SLOTS];
  low_t low_im_q[SLOTS];
  high_t high_sum_re_q[SLOTS];
  high_t high_sum_im_q[SLOTS];
  high_t high_carry_re_q[SLOTS];
  high_t high_carry_im_q[SLOTS];
  logic [SHIFT_WIDTH-1:0] product_shift_q[SLOTS];
  basis_t basis_re_q[SLOTS];
  basis_t basis_im_q[SLOTS];

  // sample registers, the high sample of a word follows the low one
  always_ff @(posedge clk) begin
    if (early_arrival) begin
      early_q <= ram_word[IQ_WIDTH-1:0];
      early_high_q <= ram_word[CAP_DATA_WIDTH-1:IQ_WIDTH];
    end else begin
      early_q <= early_high_q;
    end
    if (late_arrival) begin
      late_q <= ram_word[IQ_WIDTH-1:0];
      late_high_q <= ram_word[CAP_DATA_WIDTH-1:IQ_WIDTH];
    end else begin
      late_q <= late_high_q;
    end
  end

  logic magnitude_valid;
  logic magnitude_tag;
  logic unused_magnitude;

  hmp_magnitude #(
      .WIDTH(SAMPLE_WIDTH),
      .TAG_WIDTH(1)
  ) u_magnitude (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .in_i(early_q.i),
      .in_q(early_q.q),
      .in_tag(1'b0),
      .out_valid(magnitude_valid),
      .magnitude(root),
      .out_tag(magnitude_tag)
  );

  assign unused_magnitude = magnitude_valid ^ magnitude_tag;
  assign magnitude = root;

  // normalized magnitude and its powers
  assign root_scaled = RHO_WIDTH'(inject ? inject_peak : root) << norm_shift;

  // Every power takes one stage for its product and the next for its rounding, so no stage
  // holds a product and its rounding add together. The bits below the rounding bit cannot
  // reach the rounded power, so they are not registered.
  assign square_full = unit_q[0] * unit_q[0];
  assign cube_full = square_q[0] * unit_q[2];
  assign fourth_full = cube_q[0] * unit_q[4];

  logic unused_low;
  assign unused_low = ^{
    square_full[RHO_FRAC-2:0], cube_full[RHO_FRAC-2:0], fourth_full[RHO_FRAC-2:0]
  };

  always_ff @(posedge clk) begin
    unit_q[0] <= root_scaled;
    for (int stage = 1; stage < 7; stage++) begin
      unit_q[stage] <= unit_q[stage-1];
    end
    square_high_q <= square_full[RHO_PRODUCT_WIDTH-1:RHO_FRAC-1];
    square_q[0]   <= rho_round(square_high_q);
    for (int stage = 1; stage < 5; stage++) begin
      square_q[stage] <= square_q[stage-1];
    end
    cube_high_q <= cube_full[RHO_PRODUCT_WIDTH-1:RHO_FRAC-1];
    cube_q[0]   <= rho_round(cube_high_q);
    for (int stage = 1; stage < 3; stage++) begin
      cube_q[stage] <= cube_q[stage-1];
    end
    fourth_high_q <= fourth_full[RHO_PRODUCT_WIDTH-1:RHO_FRAC-1];
    fourth_q <= rho_round(fourth_high_q);
  end

  // powers of the row sample, and the sample window where entry d holds sample n - d
  assign power_now[0] = unit_q[6];
  assign power_now[1] = square_q[4];
  assign power_now[2] = cube_q[2];
  assign power_now[3] = fourth_q;

  // The late read keeps the parity opposite to the early reads, so the sample waits a clock to
  // meet the powers.
  always_ff @(posedge clk) begin
    late_delay_q <= late_q;
    y_window[0]  <= late_delay_q;
    for (int depth = 1; depth < MEM_DEPTH; depth++) begin
      y_window[depth] <= y_window[depth-1];
    end
  end

  // The two slots of a pair always take the same branch, so they share the window sample.
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    iq_t y_select;

    always_comb begin
      y_select = y_window[0];
      for (int depth = 1; depth < MEM_DEPTH; depth++) begin
        if (32'(pair_sample_y[pair]) == depth) begin
          y_select = y_window[depth];
        end
      end
    end

    assign operand_re_next[pair] = inject ? OPERAND_WIDTH'(inject_peak) + OPERAND_WIDTH'(1) :
        OPERAND_WIDTH'(y_select.i);
    assign operand_im_next[pair] = inject ? '0 : OPERAND_WIDTH'(y_select.q);

    always_ff @(posedge clk) begin
      operand_re_q[pair] <= operand_re_next[pair];
      operand_im_q[pair] <= operand_im_next[pair];
    end

    // The odd slot of the pair multiplies a kept copy of each operand, so each operand
    // register drives one multiplier and can be placed beside it.
    hmp_keep_reg #(
        .WIDTH(OPERAND_WIDTH)
    ) u_operand_re_copy (
        .clk(clk),
        .d  (operand_re_next[pair]),
        .q  (operand_re_copy_q[pair])
    );

    hmp_keep_reg #(
        .WIDTH(OPERAND_WIDTH)
    ) u_operand_im_copy (
        .clk(clk),
        .d  (operand_im_next[pair]),
        .q  (operand_im_copy_q[pair])
    );
  end

  // The prescale cycles read the real sum of a slot as the plain product, so the products of
  // injected operands take no rounding constant.
  always_ff @(posedge clk) begin
    operand_inject_q <= inject;
  end

  // slot operands, products, then the rounding
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    rho_t rho_select;
    operand_t operand_re;
    operand_t operand_im;
    logic [SHIFT_WIDTH-1:0] shift;
    term_t round;
    term_t terms_re[TERMS];
    term_t terms_im[TERMS];
    term_t sum_re;
    term_t sum_im;
    term_t carry_re;
    term_t carry_im;
    low_t low_re;
    low_t low_im;
    high_t high_re;
    high_t high_im;
    sum_t total_re;
    sum_t total_im;

    always_comb begin
      rho_select = RHO_UNITY;
      for (int power = 1; power < POWERS; power++) begin
        if (32'(slot_power[slot]) == power) begin
          rho_select = power_now[power-1];
        end
      end
    end

    // Each slot delays only its own power, which enters at the depth of its sample, so
    // delay entry 0 is the registered operand and no window multiplexer sits in front of
    // the product.
    assign rho_next[slot] = (slot_sample_rho[slot] == '0) ? rho_select : rho_delay_q[slot][1];

    always_ff @(posedge clk) begin
      rho_delay_q[slot][MEM_DEPTH] <= rho_select;
      for (int depth = 1; depth < MEM_DEPTH; depth++) begin
        if (32'(slot_sample_rho[slot]) == depth) begin
          rho_delay_q[slot][depth] <= rho_select;
        end else begin
          rho_delay_q[slot][depth] <= rho_delay_q[slot][depth+1];
        end
      end
      rho_delay_q[slot][0] <= rho_next[slot];
    end

    // The imaginary product reads a kept copy of the power, so the power register of the
    // slot drives only the real product.
    hmp_keep_reg #(
        .WIDTH(RHO_WIDTH)
    ) u_rho_copy (
        .clk(clk),
        .d  (rho_next[slot]),
        .q  (rho_copy_q[slot])
    );

    // operands of the two products
    if (slot % 2 == 0) begin : g_pair_register
      assign operand_re = operand_re_q[slot/2];
      assign operand_im = operand_im_q[slot/2];
    end else begin : g_pair_copy
      assign operand_re = operand_re_copy_q[slot/2];
      assign operand_im = operand_im_copy_q[slot/2];
    end

    // Booth rows of each product with its rounding constant, compressed to a sum and a carry
    assign shift = power_shift[slot_power[slot]];
    assign round = round_constant(shift);
    always_comb begin
      product_terms(operand_re, rho_delay_q[slot][0], operand_inject_q ? '0 : round, terms_re);
      product_terms(operand_im, rho_copy_q[slot], round, terms_im);
    end

    hmp_dpd_csa #(
        .WIDTH(ROUND_WIDTH),
        .TERMS(TERMS)
    ) u_csa_re (
        .terms(terms_re),
        .sum  (sum_re),
        .carry(carry_re)
    );

    hmp_dpd_csa #(
        .WIDTH(ROUND_WIDTH),
        .TERMS(TERMS)
    ) u_csa_im (
        .terms(terms_im),
        .sum  (sum_im),
        .carry(carry_im)
    );

    // The product stage adds the lower bits of the sum and the carry, and the next stage the
    // upper bits, so neither stage holds a whole product and its final adder.
    assign low_re = low_t'(sum_re[LOW_WIDTH-1:0]) + low_t'(carry_re[LOW_WIDTH-1:0]);
    assign low_im = low_t'(sum_im[LOW_WIDTH-1:0]) + low_t'(carry_im[LOW_WIDTH-1:0]);

    always_ff @(posedge clk) begin
      low_re_q[slot] <= low_re;
      low_im_q[slot] <= low_im;
      high_sum_re_q[slot] <= sum_re[ROUND_WIDTH-1:LOW_WIDTH];
      high_sum_im_q[slot] <= sum_im[ROUND_WIDTH-1:LOW_WIDTH];
      high_carry_re_q[slot] <= carry_re[ROUND_WIDTH-1:LOW_WIDTH];
      high_carry_im_q[slot] <= carry_im[ROUND_WIDTH-1:LOW_WIDTH];
      product_shift_q[slot] <= shift;
    end

    // rounded by the shift t, whose half LSB is already in the sum
    assign high_re = high_sum_re_q[slot] + high_carry_re_q[slot] +
        high_t'(low_re_q[slot][LOW_WIDTH]);
    assign high_im = high_sum_im_q[slot] + high_carry_im_q[slot] +
        high_t'(low_im_q[slot][LOW_WIDTH]);
    assign total_re = {high_re, low_re_q[slot][LOW_WIDTH-1:0]};
    assign total_im = {high_im, low_im_q[slot][LOW_WIDTH-1:0]};

    always_ff @(posedge clk) begin
      basis_re_q[slot] <= basis_saturate(total_re >>> product_shift_q[slot]);
      basis_im_q[slot] <= basis_saturate(total_im >>> product_shift_q[slot]);
    end

    assign slot_product[slot] = total_re[PRODUCT_WIDTH-1:0];
    assign basis_re[slot] = basis_re_q[slot];
    assign basis_im[slot] = basis_im_q[slot];
  end

  // Rows of the operand times the radix-4 Booth digits of the power, which is unsigned, so
  // its top digit is never negative. A row's sign bit is inverted and one constant term
  // completes every sign extension, so no sign bit spreads over the columns above its row.
  // The carry that completes a negative row sits in a free bit of the next row, and the
  // last one in the constant term. The rounding constant fills the free bits below the last
  // row and above the first, and these two rows enter the tree last, because the rounding
  // constant is decoded from the slot's power in the same clock.
  function automatic void product_terms(operand_t multiplicand, rho_t multiplier, term_t round,
                                        output term_t terms[TERMS]);
    logic [2*DIGITS:0] bits;
    digit_t digit;
    row_t row;
    logic [DIGITS-2:0] negative;
    term_t rows[DIGITS];
    term_t constant;
    bits = {(2 * DIGITS - RHO_WIDTH)'(0), multiplier, 1'b0};
    for (int k = 0; k < DIGITS; k++) begin
      digit = booth_digit(bits[2*k+:3]);
      row = digit.one ? row_t'(multiplicand) : digit.two ? row_t'(multiplicand) <<< 1 : '0;
      row = digit.negative ? ~row : row;
      row[ROW_WIDTH-1] = ~row[ROW_WIDTH-1];
      rows[k] = term_t'($unsigned(row)) << (2 * k);
      if (k < DIGITS - 1) begin
        negative[k] = digit.negative;
      end
    end

    for (int k = 0; k < DIGITS - 2; k++) begin
      rows[k+1][2*k] = negative[k];
    end
    constant = SIGN_CONSTANT;
    constant[2*(DIGITS-2)] = negative[DIGITS-2];
    rows[DIGITS-1] = rows[DIGITS-1] | (round & ROUND_LOW);
    rows[0] = rows[0] | (round & ~ROUND_LOW);

    for (int k = 1; k < DIGITS - 1; k++) begin
      terms[k-1] = rows[k];
    end
    terms[DIGITS-2] = constant;
    terms[DIGITS-1] = rows[DIGITS-1];
    terms[DIGITS]   = rows[0];
  endfunction

  function automatic digit_t booth_digit(logic [2:0] triple);
    digit_t value;
    value.negative = triple[2];
    value.one = triple[1] ^ triple[0];
    value.two = (triple == 3'b100) || (triple == 3'b011);
    return value;
  endfunction

  // minus 2^(ROW_WIDTH - 1) at the weight of every row
  function automatic term_t sign_constant();
    term_t value;
    value = '0;
    for (int k = 0; k < DIGITS; k++) begin
      value = value - (term_t'(1) << (ROW_WIDTH - 1 + 2 * k));
    end
    return value;
  endfunction

  // Half an LSB of the shifted sum, 2^(t - 1), and none for t = 0. The prescale holds t at 36
  // or below, so the constant fits the sum.
  function automatic term_t round_constant(logic [SHIFT_WIDTH-1:0] shift);
    if (shift == '0) begin
      return '0;
    end
    return term_t'(1) << (shift - 1'b1);
  endfunction

  // the rounded power stays below 2^19 because both factors are below 2^19
  function automatic rho_t rho_round(rho_high_t value);
    return RHO_WIDTH'((value + rho_high_t'(1)) >> 1);
  endfunction

  function automatic basis_t basis_saturate(sum_t value);
    if (value > ROUND_WIDTH'(BASIS_MAX)) begin
      return BASIS_MAX;
    end
    if (value < -ROUND_WIDTH'(BASIS_MAX)) begin
      return -BASIS_MAX;
    end
    return value[BASIS_WIDTH-1:0];
  endfunction

endmodule
