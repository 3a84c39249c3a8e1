module hmp_chan_fir
  import hmp_pkg::*;
  import hmp_coef_pkg::*;
  import hmp_carrier_csd_pkg::*;
(
    input logic clk,
    input iq_t taps[CHAN_TAPS],
    output iq_t filtered
);

  localparam int unsigned TERMS = (CHAN_TAPS + 1) / 2;
  localparam int unsigned CENTER = CHAN_TAPS / 2;
  localparam int unsigned FOLD_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned PARTS = 2;

  typedef int unsigned term_map_t[TERMS];

  // consecutive products, greedily packed up to GROUP_DIGITS digits
  function automatic term_map_t group_map();
    term_map_t   map;
    int unsigned group = 0;
    int unsigned digits = 0;
    for (int unsigned k = 0; k < TERMS; k++) begin
      int unsigned weight = csd_weight(int'(CHAN_COEF[k]));
      if ((digits != 0) && (digits + weight > GROUP_DIGITS)) begin
        group++;
        digits = 0;
      end
      digits += weight;
      map[k] = group;
    end
    return map;
  endfunction

  localparam term_map_t GROUP_OF = group_map();

  function automatic int unsigned group_first(int unsigned group);
    for (int unsigned k = 0; k < TERMS; k++) begin
      if (GROUP_OF[k] == group) begin
        return k;
      end
    end
    return TERMS;
  endfunction

  function automatic int unsigned group_size(int unsigned group);
    int unsigned size = 0;
    for (int unsigned k = 0; k < TERMS; k++) begin
      size += (GROUP_OF[k] == group) ? 1 : 0;
    end
    return size;
  endfunction

  // A folded operand lies within +-2^16. Sums are in units of 2^CHAN_TRUNC_BIT,
  // and each truncated digit term may add one unit to the bound.
  function automatic longint term_bound(int coef);
    return ((magnitude(coef) << (FOLD_WIDTH - 1)) >> CHAN_TRUNC_BIT) + longint'(csd_weight(coef));
  endfunction

  function automatic int unsigned group_width(int unsigned group);
    longint bound = 0;
    for (int unsigned k = 0; k < TERMS; k++) begin
      if (GROUP_OF[k] == group) begin
        bound += term_bound(int'(CHAN_COEF[k]));
      end
    end
    return signed_width(bound);
  endfunction

  localparam int unsigned GROUPS = GROUP_OF[TERMS-1] + 1;
  localparam int unsigned PARTIALS = (GROUPS + TREE_RADIX - 1) / TREE_RADIX;

  localparam int unsigned ROUND_SHIFT = COEF_FRAC - CHAN_TRUNC_BIT;

  // enough bits for the largest sum and its rounding constant
  function automatic int unsigned sum_width();
    longint bound = longint'(1) << (ROUND_SHIFT - 1);
    for (int unsigned k = 0; k < TERMS; k++) begin
      bound += term_bound(int'(CHAN_COEF[k]));
    end
    return signed_width(bound);
  endfunction

  localparam int unsigned SUM_WIDTH = sum_width();

  if (PARTIALS > TREE_RADIX) begin : g_depth
    $error("hmp_chan_fir: too many product groups for one tree level");
  end

  sample_t result[PARTS];

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic signed [FOLD_WIDTH-1:0] folded[TERMS];
    logic signed [SUM_WIDTH-1:0] group_sum[GROUPS];
    logic signed [SUM_WIDTH-1:0] partial[PARTIALS];
    logic signed [SUM_WIDTH-1:0] total;

    // symmetric fold
    always_comb begin
      for (int k = 0; k < CENTER; k++) begin
        folded[k] = FOLD_WIDTH'($signed(taps[k][part*SAMPLE_WIDTH+:SAMPLE_WIDTH])) +
            FOLD_WIDTH'($signed(taps[CHAN_TAPS-1-k][part*SAMPLE_WIDTH+:SAMPLE_WIDTH]));
      end
      folded[CENTER] = FOLD_WIDTH'($signed(taps[CENTER][part*SAMPLE_WIDTH+:SAMPLE_WIDTH]));
    end

    // constant products, summed per group and registered at the group width
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int unsigned FIRST = group_first(g);
      localparam int unsigned SIZE = group_size(g);
      localparam int unsigned WIDTH = group_width(g);

      logic signed [WIDTH-1:0] product[SIZE];
      logic signed [WIDTH-1:0] sum;
      logic signed [WIDTH-1:0] held;

      for (genvar m = 0; m < SIZE; m++) begin : g_term
        hmp_csd_mult #(
            .COEF(int'(CHAN_COEF[FIRST+m])),
            .IN_WIDTH(FOLD_WIDTH),
            .OUT_WIDTH(WIDTH),
            .TRUNC(CHAN_TRUNC_BIT)
        ) u_mult (
            .operand(folded[FIRST+m]),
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

      assign group_sum[g] = SUM_WIDTH'(held);
    end

    hmp_carrier_sum_tree #(
        .COUNT(GROUPS),
        .WIDTH(SUM_WIDTH),
        .RADIX(TREE_RADIX)
    ) u_tree (
        .clk  (clk),
        .terms(group_sum),
        .sums (partial)
    );

    // last sum, round and saturate
    always_comb begin
      total = partial[0];
      for (int p = 1; p < PARTIALS; p++) begin
        total = total + partial[p];
      end
      total = total + (SUM_WIDTH'(1) <<< (ROUND_SHIFT - 1));
    end

    always_ff @(posedge clk) begin
      result[part] <= saturate(64'(total >>> ROUND_SHIFT));
    end
  end

  assign filtered = '{q: result[1], i: result[0]};

endmodule
