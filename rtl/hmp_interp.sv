module hmp_interp
  import hmp_pkg::*;
  import hmp_coef_pkg::*;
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

  function automatic int unsigned sum_levels(int unsigned count);
    int unsigned levels = 1;
    int unsigned reach = 4;
    while (reach < count) begin
      reach = reach * 4;
      levels++;
    end
    return levels;
  endfunction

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

  function automatic int unsigned sum_width();
    longint largest = 0;
    for (int unsigned p = 0; p < INTERP_FACTOR; p++) begin
      longint total = 0;
      for (int unsigned k = 0; k < TAPS; k++) begin
        longint coef = longint'(phase_coef(p, k));
        total += (coef < 0) ? -coef : coef;
      end
      largest = (total > largest) ? total : largest;
    end
    return $clog2((largest << SAMPLE_WIDTH) + 1) + 1;
  endfunction

  localparam int unsigned LEVELS = sum_levels(SUM_TERMS);
  localparam int unsigned SUM_WIDTH = sum_width();
  localparam int unsigned POST_WIDTH = SUM_WIDTH + 2;

  // in.valid to the ring write
  localparam int unsigned PUSH_STAGE = LEVELS + 4;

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
    logic signed [SUM_WIDTH-1:0] pair_sum_product[PAIRS][SUM_TERMS];
    logic signed [SUM_WIDTH-1:0] pair_diff_product[PAIRS][HALF];
    logic signed [SUM_WIDTH-1:0] center_product[SUM_TERMS];
    logic signed [SUM_WIDTH-1:0] pair_sum[PAIRS];
    logic signed [SUM_WIDTH-1:0] pair_diff[PAIRS];
    logic signed [SUM_WIDTH-1:0] center_sum;
    logic signed [POST_WIDTH-1:0] twice_early[PAIRS];
    logic signed [POST_WIDTH-1:0] twice_late[PAIRS];
    logic signed [POST_WIDTH-1:0] center_rounded;

    // symmetric fold
    always_ff @(posedge clk) begin
      for (int k = 0; k < HALF; k++) begin
        fold_sum[k]  <= FOLD_WIDTH'(history[part][k]) + FOLD_WIDTH'(history[part][TAPS-1-k]);
        fold_diff[k] <= FOLD_WIDTH'(history[part][k]) - FOLD_WIDTH'(history[part][TAPS-1-k]);
      end
      if (ODD != 0) begin
        fold_sum[SUM_TERMS-1] <= FOLD_WIDTH'(history[part][HALF]);
      end
    end

    // constant products
    for (genvar k = 0; k < SUM_TERMS; k++) begin : g_sum_tap
      for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
        hmp_csd_mult #(
            .COEF(pair_sum_coef(pair, k)),
            .IN_WIDTH(FOLD_WIDTH),
            .OUT_WIDTH(SUM_WIDTH)
        ) u_mult (
            .clk(clk),
            .operand(fold_sum[k]),
            .product(pair_sum_product[pair][k])
        );
      end

      hmp_csd_mult #(
          .COEF(phase_coef(CENTER_PHASE, k)),
          .IN_WIDTH(FOLD_WIDTH),
          .OUT_WIDTH(SUM_WIDTH)
      ) u_center (
          .clk(clk),
          .operand(fold_sum[k]),
          .product(center_product[k])
      );
    end

    for (genvar k = 0; k < HALF; k++) begin : g_diff_tap
      for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
        hmp_csd_mult #(
            .COEF(pair_diff_coef(pair, k)),
            .IN_WIDTH(FOLD_WIDTH),
            .OUT_WIDTH(SUM_WIDTH)
        ) u_mult (
            .clk(clk),
            .operand(fold_diff[k]),
            .product(pair_diff_product[pair][k])
        );
      end
    end

    // sums
    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_tree
      hmp_carrier_sum_tree #(
          .COUNT (SUM_TERMS),
          .WIDTH (SUM_WIDTH),
          .LEVELS(LEVELS)
      ) u_sum (
          .clk  (clk),
          .terms(pair_sum_product[pair]),
          .sum  (pair_sum[pair])
      );

      hmp_carrier_sum_tree #(
          .COUNT (HALF),
          .WIDTH (SUM_WIDTH),
          .LEVELS(LEVELS)
      ) u_diff (
          .clk  (clk),
          .terms(pair_diff_product[pair]),
          .sum  (pair_diff[pair])
      );
    end

    hmp_carrier_sum_tree #(
        .COUNT (SUM_TERMS),
        .WIDTH (SUM_WIDTH),
        .LEVELS(LEVELS)
    ) u_center_tree (
        .clk  (clk),
        .terms(center_product),
        .sum  (center_sum)
    );

    // the pair sums give twice each phase, so they round by one more bit
    always_ff @(posedge clk) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        twice_early[pair] <= POST_WIDTH'(pair_sum[pair]) + POST_WIDTH'(pair_diff[pair])
            + (POST_WIDTH'(1) <<< COEF_FRAC);
        twice_late[pair] <= POST_WIDTH'(pair_sum[pair]) - POST_WIDTH'(pair_diff[pair])
            + (POST_WIDTH'(1) <<< COEF_FRAC);
      end
      center_rounded <= POST_WIDTH'(center_sum) + (POST_WIDTH'(1) <<< (COEF_FRAC - 1));
    end

    always_comb begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        phase_out[part][pair] = saturate(64'(twice_early[pair] >>> (COEF_FRAC + 1)));
        phase_out[part][INTERP_FACTOR-1-pair] = saturate(64'(twice_late[pair] >>> (COEF_FRAC + 1)));
      end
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
