module hmp_interp
  import hmp_pkg::*;
  import hmp_coef_pkg::*;
  import hmp_carrier_csd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hmp_iq_if.sink in,
    hmp_iq_if.source out
);

  localparam int unsigned TAPS = INTERP_PHASE_TAPS;
  localparam int unsigned HALF = TAPS / 2;
  localparam int unsigned ODD = TAPS % 2;
  localparam int unsigned SUM_TERMS = HALF + ODD;
  localparam int unsigned PAIRS = 2;
  localparam int unsigned CENTER_PHASE = 2;
  localparam int unsigned PARTS = 2;
  localparam int unsigned FOLD_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned RING = 2 * INTERP_FACTOR;
  localparam int unsigned RING_PAIRS = RING / LANES;
  localparam int unsigned PAIR_INDEX_WIDTH = $clog2(RING_PAIRS);
  localparam int unsigned OCCUPANCY_WIDTH = $clog2(RING + 1);
  localparam int unsigned NO_DIGIT = 32;

  // The folded operands come from registers, so a group takes up to 12 digits, one
  // carry-save level more than the channel filter's groups, and the output stage adds
  // at most two groups per sum.
  localparam int unsigned DIGITS_PER_GROUP = 12;
  localparam int unsigned MAX_GROUPS = 2;

  function automatic int phase_coef(int unsigned phase, int unsigned k);
    return int'(INTERP_COEF[INTERP_FACTOR*k+phase]);
  endfunction

  // phases p and 4-p are mirror images, so their sum and difference each
  // need one product per tap pair
  function automatic int pair_sum_coef(int unsigned phase, int unsigned k);
    if (k < HALF) begin
      return phase_coef(phase, k) + phase_coef(phase, TAPS - 1 - k);
    end
    return 2 * phase_coef(phase, k);
  endfunction

  function automatic int pair_diff_coef(int unsigned phase, int unsigned k);
    return phase_coef(phase, k) - phase_coef(phase, TAPS - 1 - k);
  endfunction

  // the five sums: pair sum and difference for phases 0 and 4, then for
  // phases 1 and 3, then the centre phase
  localparam int unsigned SUMS = 2 * PAIRS + 1;
  localparam int unsigned CENTER_SUM = 2 * PAIRS;

  function automatic bit is_diff(int unsigned sum_index);
    return (sum_index < CENTER_SUM) && (sum_index % 2 == 1);
  endfunction

  function automatic int unsigned term_count(int unsigned sum_index);
    return is_diff(sum_index) ? HALF : SUM_TERMS;
  endfunction

  function automatic int term_coef(int unsigned sum_index, int unsigned k);
    if (sum_index == CENTER_SUM) begin
      return phase_coef(CENTER_PHASE, k);
    end
    if (is_diff(sum_index)) begin
      return pair_diff_coef(sum_index / 2, k);
    end
    return pair_sum_coef(sum_index / 2, k);
  endfunction

  function automatic int unsigned trailing_zeros(int value);
    if (value == 0) begin
      return NO_DIGIT;
    end
    for (int unsigned d = 0; d < NO_DIGIT; d++) begin
      if (value[d]) begin
        return d;
      end
    end
    return NO_DIGIT;
  endfunction

  typedef logic [SUMS-1:0][SUM_TERMS-1:0][31:0] term_map_t;

  // consecutive products, which are close in size, greedily packed up to
  // DIGITS_PER_GROUP digits
  function automatic term_map_t group_map();
    term_map_t map = '0;
    for (int unsigned sum_index = 0; sum_index < SUMS; sum_index++) begin
      int unsigned group = 0;
      int unsigned digits = 0;
      for (int unsigned k = 0; k < SUM_TERMS; k++) begin
        int unsigned weight = (k < term_count(sum_index)) ? csd_weight(term_coef(sum_index, k)) : 0;
        if ((digits != 0) && (digits + weight > DIGITS_PER_GROUP)) begin
          group++;
          digits = 0;
        end
        digits += weight;
        map[sum_index][k] = group;
      end
    end
    return map;
  endfunction

  localparam term_map_t GROUP_OF = group_map();

  function automatic int unsigned group_count(int unsigned sum_index);
    return GROUP_OF[sum_index][term_count(sum_index)-1] + 1;
  endfunction

  // groups hold consecutive products
  function automatic int unsigned group_first(int unsigned sum_index, int unsigned group);
    for (int unsigned k = 0; k < term_count(sum_index); k++) begin
      if (GROUP_OF[sum_index][k] == group) begin
        return k;
      end
    end
    return term_count(sum_index);
  endfunction

  function automatic int unsigned group_size(int unsigned sum_index, int unsigned group);
    int unsigned size = 0;
    for (int unsigned k = 0; k < term_count(sum_index); k++) begin
      size += (GROUP_OF[sum_index][k] == group) ? 1 : 0;
    end
    return size;
  endfunction

  // lowest digit of a group, below which its sum is always zero
  function automatic int unsigned group_shift(int unsigned sum_index, int unsigned group);
    int unsigned shift = NO_DIGIT;
    for (int unsigned k = 0; k < term_count(sum_index); k++) begin
      int unsigned low = trailing_zeros(term_coef(sum_index, k));
      if ((GROUP_OF[sum_index][k] == group) && (low < shift)) begin
        shift = low;
      end
    end
    return (shift == NO_DIGIT) ? 0 : shift;
  endfunction

  // a folded operand lies within +-2^16
  function automatic longint group_bound(int unsigned sum_index, int unsigned group);
    longint bound = 0;
    for (int unsigned k = 0; k < term_count(sum_index); k++) begin
      if (GROUP_OF[sum_index][k] == group) begin
        int scaled = term_coef(sum_index, k) >>> group_shift(sum_index, group);
        bound += magnitude(scaled) << (FOLD_WIDTH - 1);
      end
    end
    return bound;
  endfunction

  // outputs: phase pairs 0 and 4, 1 and 3, then the centre phase
  function automatic int unsigned output_of(int unsigned sum_index);
    return (sum_index == CENTER_SUM) ? PAIRS : sum_index / 2;
  endfunction

  // the pair sums give twice each phase, so they round by one more bit
  function automatic int unsigned round_shift(int unsigned output_index);
    return (output_index == PAIRS) ? COEF_FRAC : COEF_FRAC + 1;
  endfunction

  // every sum feeding one output is added in units of its lowest digit
  function automatic int unsigned output_shift(int unsigned output_index);
    int unsigned shift = NO_DIGIT;
    for (int unsigned sum_index = 0; sum_index < SUMS; sum_index++) begin
      if (output_of(sum_index) == output_index) begin
        for (int unsigned g = 0; g < group_count(sum_index); g++) begin
          shift = (group_shift(sum_index, g) < shift) ? group_shift(sum_index, g) : shift;
        end
      end
    end
    return (shift >= round_shift(output_index)) ? round_shift(output_index) - 1 : shift;
  endfunction

  // Sums are taken modulo 2^width, where the width holds the rounded phase
  // output before saturation. Group sums may overflow it on the way and the
  // total still comes out exact.
  function automatic int unsigned output_width(int unsigned output_index);
    int unsigned phase = (output_index == PAIRS) ? CENTER_PHASE : output_index;
    longint bound = 0;
    for (int unsigned k = 0; k < TAPS; k++) begin
      bound += magnitude(phase_coef(phase, k)) << (SAMPLE_WIDTH - 1);
    end
    if (output_index != PAIRS) begin
      bound = 2 * bound;
    end
    bound += longint'(1) << (round_shift(output_index) - 1);
    return signed_width(bound >> output_shift(output_index));
  endfunction

  function automatic int unsigned widest_output();
    int unsigned widest = 0;
    for (int unsigned output_index = 0; output_index <= PAIRS; output_index++) begin
      widest = (output_width(output_index) > widest) ? output_width(output_index) : widest;
    end
    return widest;
  endfunction

  localparam int unsigned TOTAL_WIDTH = widest_output();

  // in.valid to the ring write of Q: history, group registers of I, then of Q
  localparam int unsigned PUSH_STAGE = 3;

  logic unit_rst_n;
  logic history_clk;
  sample_t history[PARTS][TAPS];
  logic [PUSH_STAGE-1:0] valid_pipe;
  logic [PUSH_STAGE-1:0] mark_pipe;
  logic push;
  logic push_mark;
  logic write_i;
  sample_t engine_window[TAPS];
  logic signed [FOLD_WIDTH-1:0] fold_sum[SUM_TERMS];
  logic signed [FOLD_WIDTH-1:0] fold_diff[HALF];
  logic signed [TOTAL_WIDTH-1:0] total[SUMS];

  sample_t phase_out[INTERP_FACTOR];
  iq_t ring[RING];
  logic write_half;
  logic even_mark;
  logic [PAIR_INDEX_WIDTH-1:0] read_pair;
  logic [OCCUPANCY_WIDTH-1:0] occupancy;
  logic pop;

  hmp_reset_leaves #(
      .LEAVES(1)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(unit_rst_n)
  );

  // The history shifts only on an input, so it runs on a gated clock instead of
  // holding through an enable multiplexer per flop, and in.valid drives the gate
  // rather than every flop. The gate also opens in reset to clear the history.
  hmp_clock_gate u_history_gate (
      .clk(clk),
      .enable(in.valid || !unit_rst_n),
      .gated_clk(history_clk)
  );

  // history, s[c] first
  always_ff @(posedge history_clk) begin
    if (!unit_rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int k = 0; k < TAPS; k++) begin
          history[part][k] <= '0;
        end
      end
    end else begin
      history[0][0] <= in.data[0].i;
      history[1][0] <= in.data[0].q;
      for (int part = 0; part < PARTS; part++) begin
        for (int k = 1; k < TAPS; k++) begin
          history[part][k] <= history[part][k-1];
        end
      end
    end
  end

  // One engine filters I in the cycle after an input and Q in the cycle after that, from
  // folds registered a cycle earlier. The I fold is taken in the input cycle itself, from the
  // window that the history will hold after the shift. Inputs are at least two cycles apart,
  // so the Q fold never meets an input. The select has one register per tap, each a one-bit
  // register with the keep attribute, so no net drives the multiplexers of the whole history.
  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    logic q_select_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        q_select_q <= 1'b0;
      end else begin
        q_select_q <= in.valid;
      end
    end

    if (k == 0) begin : g_newest
      assign engine_window[k] = q_select_q ? history[1][k] : in.data[0].i;
    end else begin : g_older
      assign engine_window[k] = q_select_q ? history[1][k] : history[0][k-1];
    end
  end

  // symmetric fold
  always_ff @(posedge clk) begin
    for (int k = 0; k < HALF; k++) begin
      fold_sum[k]  <= FOLD_WIDTH'(engine_window[k]) + FOLD_WIDTH'(engine_window[TAPS-1-k]);
      fold_diff[k] <= FOLD_WIDTH'(engine_window[k]) - FOLD_WIDTH'(engine_window[TAPS-1-k]);
    end
    if (ODD != 0) begin
      fold_sum[SUM_TERMS-1] <= FOLD_WIDTH'(engine_window[HALF]);
    end
  end

  for (genvar sum_index = 0; sum_index < SUMS; sum_index++) begin : g_sum
    localparam int unsigned TERMS_HERE = term_count(sum_index);
    localparam int unsigned GROUPS = group_count(sum_index);
    localparam int unsigned OUTPUT = output_of(sum_index);
    localparam int unsigned WIDTH = output_width(OUTPUT);
    localparam int unsigned SHIFT = output_shift(OUTPUT);
    localparam bit ROUNDED = !is_diff(sum_index);

    logic signed [FOLD_WIDTH-1:0] operand[TERMS_HERE];
    logic signed [WIDTH-1:0] aligned[GROUPS];
    logic signed [WIDTH-1:0] sum_here;

    if (GROUPS > MAX_GROUPS) begin : g_depth
      $error("hmp_interp: too many product groups for the output stage");
    end

    if (is_diff(sum_index)) begin : g_diff
      assign operand = fold_diff;
    end else begin : g_fold
      assign operand = fold_sum;
    end

    // constant products, summed per group and registered without the zero
    // bits below the group's lowest digit
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int unsigned LOW = group_shift(sum_index, g);
      localparam int unsigned FULL_WIDTH = signed_width(group_bound(sum_index, g));
      localparam int unsigned KEPT_WIDTH = WIDTH - (LOW - SHIFT);
      localparam int unsigned GROUP_WIDTH = (FULL_WIDTH < KEPT_WIDTH) ? FULL_WIDTH : KEPT_WIDTH;
      localparam int unsigned FIRST = group_first(sum_index, g);
      localparam int unsigned SIZE = group_size(sum_index, g);

      logic signed [GROUP_WIDTH-1:0] product[SIZE];
      logic signed [GROUP_WIDTH-1:0] sum;
      logic signed [GROUP_WIDTH-1:0] held;

      for (genvar m = 0; m < SIZE; m++) begin : g_term
        hmp_csd_mult #(
            .COEF(term_coef(sum_index, FIRST + m) >>> LOW),
            .IN_WIDTH(FOLD_WIDTH),
            .OUT_WIDTH(GROUP_WIDTH)
        ) u_mult (
            .operand(operand[FIRST+m]),
            .product(product[m])
        );
      end

      always_comb begin
        sum = product[0];
        for (int m = 1; m < SIZE; m++) begin
          sum = sum + product[m];
        end
      end

      always_ff @(posedge clk) begin
        held <= sum;
      end

      assign aligned[g] = WIDTH'(held) <<< (LOW - SHIFT);
    end

    // the rounding constant rides on the sum that is added, not subtracted
    always_comb begin
      sum_here = aligned[0];
      for (int g = 1; g < GROUPS; g++) begin
        sum_here = sum_here + aligned[g];
      end
      if (ROUNDED) begin
        sum_here = sum_here + (WIDTH'(1) <<< (round_shift(OUTPUT) - 1 - SHIFT));
      end
    end

    assign total[sum_index] = TOTAL_WIDTH'(sum_here);
  end

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    localparam int unsigned WIDTH = output_width(pair);
    localparam int unsigned SHIFT = round_shift(pair) - output_shift(pair);

    logic signed [WIDTH-1:0] twice_early;
    logic signed [WIDTH-1:0] twice_late;

    assign twice_early = WIDTH'(total[2*pair] + total[2*pair+1]);
    assign twice_late = WIDTH'(total[2*pair] - total[2*pair+1]);
    assign phase_out[pair] = saturate(64'(twice_early >>> SHIFT));
    assign phase_out[INTERP_FACTOR-1-pair] = saturate(64'(twice_late >>> SHIFT));
  end

  localparam int unsigned CENTER_WIDTH = output_width(PAIRS);
  localparam int unsigned CENTER_SHIFT = round_shift(PAIRS) - output_shift(PAIRS);

  logic signed [CENTER_WIDTH-1:0] center_rounded;

  assign center_rounded = CENTER_WIDTH'(total[CENTER_SUM]);
  assign phase_out[CENTER_PHASE] = saturate(64'(center_rounded >>> CENTER_SHIFT));

  // valid and mark alongside the arithmetic
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      valid_pipe <= '0;
      mark_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PUSH_STAGE-2:0], in.valid};
      mark_pipe  <= {mark_pipe[PUSH_STAGE-2:0], in.valid && in.mark};
    end
  end

  assign write_i = valid_pipe[PUSH_STAGE-2];
  assign push = valid_pipe[PUSH_STAGE-1];
  assign push_mark = mark_pipe[PUSH_STAGE-1];

  // rate buffer, five samples in and two out; the first half of the ring
  // always holds an even composite sample, the only kind that is marked
  assign pop = occupancy >= OCCUPANCY_WIDTH'(LANES);

  // Each half of the ring holds its samples for five clocks, so its I and Q
  // fields are written on gated clocks of their own. I is written in the
  // cycle before the push, when every sample of that half has been read.
  for (genvar half = 0; half < 2; half++) begin : g_ring
    logic i_clk;
    logic q_clk;
    sample_t entry_i[INTERP_FACTOR];
    sample_t entry_q[INTERP_FACTOR];

    hmp_clock_gate u_i_gate (
        .clk(clk),
        .enable(write_i && (write_half == 1'(half))),
        .gated_clk(i_clk)
    );

    hmp_clock_gate u_q_gate (
        .clk(clk),
        .enable(push && (write_half == 1'(half))),
        .gated_clk(q_clk)
    );

    always_ff @(posedge i_clk) begin
      entry_i <= phase_out;
    end

    always_ff @(posedge q_clk) begin
      entry_q <= phase_out;
    end

    for (genvar p = 0; p < INTERP_FACTOR; p++) begin : g_entry
      assign ring[INTERP_FACTOR*half+p] = '{q: entry_q[p], i: entry_i[p]};
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      write_half <= 1'b0;
      even_mark  <= 1'b0;
      read_pair  <= '0;
      occupancy  <= '0;
    end else begin
      if (push) begin
        write_half <= !write_half;
        if (!write_half) begin
          even_mark <= push_mark;
        end
      end
      if (pop) begin
        read_pair <= (read_pair == PAIR_INDEX_WIDTH'(RING_PAIRS - 1)) ? '0 : read_pair + 1'b1;
      end
      occupancy <= occupancy + (push ? OCCUPANCY_WIDTH'(INTERP_FACTOR) : '0)
          - (pop ? OCCUPANCY_WIDTH'(LANES) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      out.valid <= 1'b0;
      out.mark  <= 1'b0;
      out.data  <= '0;
    end else begin
      out.valid <= pop;
      out.mark  <= pop && (read_pair == '0) && even_mark;
      if (pop) begin
        out.data[0] <= ring[LANES*read_pair];
        out.data[1] <= ring[LANES*read_pair+1];
      end
    end
  end

endmodule
