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

  typedef logic [SUMS-1:0][SUM_TERMS-1:0][31:0] term_map_t;

  // consecutive products, greedily packed up to GROUP_DIGITS digits
  function automatic term_map_t group_map();
    term_map_t map = '0;
    for (int unsigned sum_index = 0; sum_index < SUMS; sum_index++) begin
      int unsigned group = 0;
      int unsigned digits = 0;
      for (int unsigned k = 0; k < SUM_TERMS; k++) begin
        int unsigned weight = (k < term_count(sum_index)) ? csd_weight(term_coef(sum_index, k)) : 0;
        if ((digits != 0) && (digits + weight > GROUP_DIGITS)) begin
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

  // a folded operand lies within +-2^16
  function automatic longint group_bound(int unsigned sum_index, int unsigned group);
    longint bound = 0;
    for (int unsigned k = 0; k < term_count(sum_index); k++) begin
      if (GROUP_OF[sum_index][k] == group) begin
        bound += magnitude(term_coef(sum_index, k)) << (FOLD_WIDTH - 1);
      end
    end
    return bound;
  endfunction

  function automatic int unsigned sum_width();
    int unsigned widest = 0;
    for (int unsigned sum_index = 0; sum_index < SUMS; sum_index++) begin
      longint bound = 0;
      for (int unsigned k = 0; k < term_count(sum_index); k++) begin
        bound += magnitude(term_coef(sum_index, k)) << (FOLD_WIDTH - 1);
      end
      widest = (signed_width(bound) > widest) ? signed_width(bound) : widest;
    end
    return widest;
  endfunction

  function automatic int unsigned most_partials();
    int unsigned most = 0;
    for (int unsigned sum_index = 0; sum_index < SUMS; sum_index++) begin
      int unsigned count = (group_count(sum_index) + TREE_RADIX - 1) / TREE_RADIX;
      most = (count > most) ? count : most;
    end
    return most;
  endfunction

  localparam int unsigned SUM_WIDTH = sum_width();
  localparam int unsigned POST_WIDTH = SUM_WIDTH + 2;
  localparam int unsigned PARTIALS = most_partials();

  if (2 * PARTIALS > TREE_RADIX) begin : g_depth
    $error("hmp_interp: too many product groups for one tree level");
  end

  // in.valid to the ring write, history, group and level registers
  localparam int unsigned PUSH_STAGE = 3;

  sample_t history[PARTS][TAPS];
  logic [PUSH_STAGE-1:0] valid_pipe;
  logic [PUSH_STAGE-1:0] mark_pipe;
  logic push;
  logic push_mark;

  sample_t phase_out[PARTS][INTERP_FACTOR];
  iq_t ring[RING];
  logic write_half;
  logic even_mark;
  logic [PAIR_INDEX_WIDTH-1:0] read_pair;
  logic [OCCUPANCY_WIDTH-1:0] occupancy;
  logic pop;

  // history, s[c] first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int k = 0; k < TAPS; k++) begin
          history[part][k] <= '0;
        end
      end
    end else if (in.valid) begin
      history[0][0] <= in.data[0].i;
      history[1][0] <= in.data[0].q;
      for (int part = 0; part < PARTS; part++) begin
        for (int k = 1; k < TAPS; k++) begin
          history[part][k] <= history[part][k-1];
        end
      end
    end
  end

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic signed [FOLD_WIDTH-1:0] fold_sum[SUM_TERMS];
    logic signed [FOLD_WIDTH-1:0] fold_diff[HALF];
    logic signed [SUM_WIDTH-1:0] partial[SUMS][PARTIALS];
    logic signed [POST_WIDTH-1:0] total[SUMS];
    logic signed [POST_WIDTH-1:0] twice_early[PAIRS];
    logic signed [POST_WIDTH-1:0] twice_late[PAIRS];
    logic signed [POST_WIDTH-1:0] center_rounded;

    // symmetric fold
    always_comb begin
      for (int k = 0; k < HALF; k++) begin
        fold_sum[k]  = FOLD_WIDTH'(history[part][k]) + FOLD_WIDTH'(history[part][TAPS-1-k]);
        fold_diff[k] = FOLD_WIDTH'(history[part][k]) - FOLD_WIDTH'(history[part][TAPS-1-k]);
      end
      if (ODD != 0) begin
        fold_sum[SUM_TERMS-1] = FOLD_WIDTH'(history[part][HALF]);
      end
    end

    for (genvar sum_index = 0; sum_index < SUMS; sum_index++) begin : g_sum
      localparam int unsigned TERMS_HERE = term_count(sum_index);
      localparam int unsigned GROUPS = group_count(sum_index);
      localparam int unsigned LEVEL_SUMS = (GROUPS + TREE_RADIX - 1) / TREE_RADIX;

      logic signed [FOLD_WIDTH-1:0] operand[TERMS_HERE];
      logic signed [SUM_WIDTH-1:0] group_sum[GROUPS];
      logic signed [SUM_WIDTH-1:0] level_sum[LEVEL_SUMS];

      if (is_diff(sum_index)) begin : g_diff
        assign operand = fold_diff;
      end else begin : g_fold
        assign operand = fold_sum;
      end

      // constant products, summed per group and registered at the group width
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        localparam int unsigned FIRST = group_first(sum_index, g);
        localparam int unsigned SIZE = group_size(sum_index, g);
        localparam int unsigned WIDTH = signed_width(group_bound(sum_index, g));

        logic signed [WIDTH-1:0] product[SIZE];
        logic signed [WIDTH-1:0] sum;
        logic signed [WIDTH-1:0] held;

        for (genvar m = 0; m < SIZE; m++) begin : g_term
          hmp_csd_mult #(
              .COEF(term_coef(sum_index, FIRST + m)),
              .IN_WIDTH(FOLD_WIDTH),
              .OUT_WIDTH(WIDTH)
          ) u_mult (
              .operand(operand[FIRST+m]),
              .product(product[m])
          );
        end

        always_comb begin
          sum = '0;
          for (int m = 0; m < SIZE; m++) begin
            sum = sum + product[m];
          end
        end

        always_ff @(posedge clk) begin
          held <= sum;
        end

        assign group_sum[g] = SUM_WIDTH'(held);
      end

      hmp_carrier_sum_tree #(
          .COUNT(GROUPS),
          .WIDTH(SUM_WIDTH),
          .RADIX(TREE_RADIX)
      ) u_tree (
          .clk  (clk),
          .terms(group_sum),
          .sums (level_sum)
      );

      for (genvar p = 0; p < PARTIALS; p++) begin : g_partial
        if (p < LEVEL_SUMS) begin : g_used
          assign partial[sum_index][p] = level_sum[p];
        end else begin : g_empty
          assign partial[sum_index][p] = '0;
        end
      end
    end

    always_comb begin
      for (int sum_index = 0; sum_index < SUMS; sum_index++) begin
        total[sum_index] = '0;
        for (int p = 0; p < PARTIALS; p++) begin
          total[sum_index] = total[sum_index] + POST_WIDTH'(partial[sum_index][p]);
        end
      end
    end

    // the pair sums give twice each phase, so they round by one more bit
    always_comb begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        twice_early[pair] = total[2*pair] + total[2*pair+1] + (POST_WIDTH'(1) <<< COEF_FRAC);
        twice_late[pair] = total[2*pair] - total[2*pair+1] + (POST_WIDTH'(1) <<< COEF_FRAC);
        phase_out[part][pair] = saturate(64'(twice_early[pair] >>> (COEF_FRAC + 1)));
        phase_out[part][INTERP_FACTOR-1-pair] = saturate(64'(twice_late[pair] >>> (COEF_FRAC + 1)));
      end
      center_rounded = total[CENTER_SUM] + (POST_WIDTH'(1) <<< (COEF_FRAC - 1));
      phase_out[part][CENTER_PHASE] = saturate(64'(center_rounded >>> COEF_FRAC));
    end
  end

  // valid and mark alongside the arithmetic
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      mark_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PUSH_STAGE-2:0], in.valid};
      mark_pipe  <= {mark_pipe[PUSH_STAGE-2:0], in.valid && in.mark};
    end
  end

  assign push = valid_pipe[PUSH_STAGE-1];
  assign push_mark = mark_pipe[PUSH_STAGE-1];

  // rate buffer, five samples in and two out; the first half of the ring
  // always holds an even composite sample, the only kind that is marked
  assign pop = occupancy >= OCCUPANCY_WIDTH'(LANES);

  always_ff @(posedge clk) begin
    if (push) begin
      for (int p = 0; p < INTERP_FACTOR; p++) begin
        ring[INTERP_FACTOR*write_half+p] <= '{q: phase_out[1][p], i: phase_out[0][p]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
    if (!rst_n) begin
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
