module hmp_dpd_act #(
    parameter int unsigned MEM_DEPTH   = 4,
    parameter int unsigned LUT_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    hmp_iq_if.sink in,
    hmp_iq_if.source out,
    hmp_iq_if.source ref_out,
    hmp_dpd_cfg_if.unit cfg,
    hmp_win_if.slave lut_win,
    hmp_lut_if.act lut_build
);

  import hmp_pkg::*;

  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;

  // sample window: position k holds sample 2j + 1 - k of pair j
  localparam int unsigned WINDOW = MEM_DEPTH + 2;
  localparam int unsigned X_WINDOW = MEM_DEPTH + 1;

  // lut grid
  localparam int unsigned INDEX_WIDTH = $clog2(LUT_ENTRIES);
  localparam int unsigned HALF_INDEX_WIDTH = INDEX_WIDTH - 1;
  localparam int unsigned FRACTION_BITS = lut_fraction_bits(LUT_ENTRIES);
  localparam int unsigned WEIGHT_WIDTH = FRACTION_BITS + 1;
  localparam int unsigned ENTRY_WIDTH = 2 * LUT_WIDTH;

  // lut window address fields, and the Q field of a window word
  localparam int unsigned WIN_ENTRY_WIDTH = 6;
  localparam int unsigned WIN_BRANCH_WIDTH = WIN_ADDR_WIDTH - WIN_ENTRY_WIDTH;
  localparam int unsigned WIN_Q_OFFSET = SAMPLE_WIDTH;

  // datapath widths
  localparam int unsigned DELTA_WIDTH = LUT_WIDTH + 1;
  localparam int unsigned DELTA_HIGH_WIDTH = DELTA_WIDTH - FRACTION_BITS;
  localparam int unsigned LINT_TERMS = FRACTION_BITS + 2;
  localparam int unsigned GAIN0_TERMS = MEM_DEPTH + 1;
  localparam int unsigned GAIN0_WIDTH = LUT_WIDTH + $clog2(MEM_DEPTH + 1);
  localparam int unsigned X_SUM_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned PREADD_WIDTH = LUT_WIDTH + 1;
  localparam int unsigned PREADD0_WIDTH = GAIN0_WIDTH + 1;
  localparam int unsigned PRODUCT_WIDTH = LUT_WIDTH + X_SUM_WIDTH;
  localparam int unsigned PRODUCT0_WIDTH = GAIN0_WIDTH + X_SUM_WIDTH;
  localparam int unsigned SUM_WIDTH = SAMPLE_WIDTH + LUT_WIDTH + $clog2(BRANCHES) + 2;
  localparam int unsigned SUM_TERMS = 2 * MEM_DEPTH + 1;
  localparam int unsigned ROUNDED_WIDTH = SUM_WIDTH - LUT_FRAC;
  localparam int unsigned SUM_LOW_WIDTH = LUT_FRAC + 6;
  localparam int unsigned SUM_HIGH_WIDTH = SUM_WIDTH - SUM_LOW_WIDTH;
  localparam int unsigned LOW_KEPT = SUM_LOW_WIDTH - LUT_FRAC;
  localparam int unsigned GAIN_PRODUCT_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned GAIN_ROUNDED_WIDTH = GAIN_PRODUCT_WIDTH - GAIN_FRAC;

  // one borrow per subtracted product, and the rounding half
  localparam logic [SUM_WIDTH-1:0] RE_CONSTANT = SUM_WIDTH'((1 << (LUT_FRAC - 1)) + MEM_DEPTH);
  localparam logic [SUM_WIDTH-1:0] IM_CONSTANT = SUM_WIDTH'(1 << (LUT_FRAC - 1));
  localparam logic signed [GAIN_PRODUCT_WIDTH-1:0] GAIN_HALF = GAIN_PRODUCT_WIDTH'(1 << (GAIN_FRAC - 1));
  localparam logic signed [GAIN0_WIDTH-1:0] BYPASS_GAIN = GAIN0_WIDTH'(1 << LUT_FRAC);

  // stages counted from the input pair
  localparam int unsigned STAGE_INPUT = 1;
  localparam int unsigned STAGE_INDEX = 6;
  localparam int unsigned STAGE_READ = 7;
  localparam int unsigned STAGE_LOOKUP = 8;
  localparam int unsigned STAGE_GAIN = 9;
  localparam int unsigned STAGE_PARTIAL = 11;
  localparam int unsigned STAGE_SCALE = 13;
  localparam int unsigned STAGE_OUT = 14;

  // reset leaves: control, datapath, then the latch groups of every branch
  localparam int unsigned LEAF_LOADS = 800;
  localparam int unsigned LUT_LEAVES = (2 * LUT_ENTRIES * ENTRY_WIDTH + LEAF_LOADS - 1) / LEAF_LOADS;
  localparam int unsigned CONTROL_LEAF = 0;
  localparam int unsigned DATAPATH_LEAF = 1;
  localparam int unsigned FIRST_LUT_LEAF = 2;
  localparam int unsigned RESET_LEAVES = FIRST_LUT_LEAF + BRANCHES * LUT_LEAVES;

  typedef struct packed {
    logic valid;
    logic mark;
    logic first;
    logic enable;
  } pair_ctrl_t;

  typedef iq_t [LANES-1:0] pair_t;

  // product operands of one sample x = a + jb: a, a + b and b - a
  typedef struct packed {
    logic signed [X_SUM_WIDTH-1:0] difference;
    logic signed [X_SUM_WIDTH-1:0] total;
    sample_t i;
  } x_operand_t;

  typedef struct packed {
    logic signed [LUT_WIDTH-1:0] q;
    logic signed [LUT_WIDTH-1:0] i;
  } entry_t;

  // one component of a lookup: the even entry, the difference to the odd entry above the
  // fraction, and the rounded product of its low bits with the weight
  typedef struct packed {
    logic signed [LUT_WIDTH-1:0] base;
    logic signed [DELTA_HIGH_WIDTH-1:0] delta_high;
    logic [FRACTION_BITS-1:0] delta_low;
  } lookup_t;

  if ((MEM_DEPTH < 2) || (MEM_DEPTH > MAX_MEM_DEPTH)) begin : g_depth_check
    $error("hmp_dpd_act: MEM_DEPTH must be 2 to %0d", MAX_MEM_DEPTH);
  end
  if ((LUT_ENTRIES < 16) || (LUT_ENTRIES > 64) || ((1 << INDEX_WIDTH) != LUT_ENTRIES))
  begin : g_entries_check
    $error("hmp_dpd_act: LUT_ENTRIES must be a power of two from 16 to 64");
  end
  if (STAGE_OUT != ACT_LATENCY) begin : g_latency_check
    $error("hmp_dpd_act: ACT_LATENCY must be %0d", STAGE_OUT);
  end

  // diagonal branch m reads sample n - m, cross-term branch M + j reads sample n - j - 1
  function automatic int unsigned read_position(int unsigned lane, int unsigned branch);
    if (branch < MEM_DEPTH) begin
      return 1 - lane + branch;
    end
    return 2 - lane + branch - MEM_DEPTH;
  endfunction

  // reset tree
  logic [RESET_LEAVES-1:0] leaf_rst_n;
  logic control_rst_n;
  logic datapath_rst_n;

  // lut window
  logic [WIN_BRANCH_WIDTH-1:0] win_branch;
  logic [WIN_ENTRY_WIDTH-1:0] win_entry;
  logic win_in_range;
  logic win_take;
  logic lut_write;
  logic win_ack_q;
  logic win_err_q;
  logic build_write;
  logic [BRANCHES-1:0] shadow_write_q;
  logic [INDEX_WIDTH-1:0] shadow_index_q;
  logic [ENTRY_WIDTH-1:0] shadow_data_q;

  // swap and status
  logic swap_do_q;
  logic swap_pending_q;
  logic active_valid_q;
  logic stale_q;
  logic [BRANCHES-1:0][LUT_ENTRIES-1:0] written_q;

  // control and sample delay lines
  pair_ctrl_t ctrl_q[1:STAGE_OUT];
  pair_t x_q[1:STAGE_LOOKUP];

  // index window
  logic [HALF_INDEX_WIDTH-1:0] even_index[WINDOW];
  logic [HALF_INDEX_WIDTH-1:0] odd_index[WINDOW];
  logic [WEIGHT_WIDTH-1:0] odd_weight[WINDOW];
  logic [HALF_INDEX_WIDTH-1:0] even_history_q[MEM_DEPTH];
  logic [HALF_INDEX_WIDTH-1:0] odd_history_q[MEM_DEPTH];
  logic [WEIGHT_WIDTH-1:0] weight_history_q[MEM_DEPTH];
  logic index_history_clk;

  // lookup and interpolation
  logic [BRANCHES-1:0][LANES-1:0][ENTRY_WIDTH-1:0] even_data;
  logic [BRANCHES-1:0][LANES-1:0][ENTRY_WIDTH-1:0] odd_data;
  entry_t even_read_q[LANES][BRANCHES];
  entry_t odd_read_q[LANES][BRANCHES];
  logic [WEIGHT_WIDTH-1:0] weight_read_q[LANES][BRANCHES][2];
  logic signed [LUT_WIDTH-1:0] interpolated_q[LANES][BRANCHES][2];
  entry_t lint_q[LANES][1:MEM_DEPTH-1];
  logic signed [PREADD_WIDTH-1:0] lint_total_q[LANES][1:MEM_DEPTH-1];
  logic signed [GAIN0_WIDTH-1:0] gain0_i_q[LANES];
  logic signed [GAIN0_WIDTH-1:0] gain0_q_q[LANES];
  logic signed [PREADD0_WIDTH-1:0] gain0_total_q[LANES];

  // operands of the complex products
  x_operand_t x_operand[LANES];
  x_operand_t x_window[X_WINDOW];
  x_operand_t x_operand_q[LANES];
  x_operand_t x_history_q[MEM_DEPTH-1];
  logic x_history_clk;
  x_operand_t x_term_q[LANES][MEM_DEPTH];

  // products and branch sum
  logic [SUM_WIDTH-1:0] re_terms[LANES][SUM_TERMS];
  logic [SUM_WIDTH-1:0] im_terms[LANES][SUM_TERMS];
  logic [SUM_HIGH_WIDTH-1:0] re_sum_q[LANES];
  logic [SUM_HIGH_WIDTH-1:0] re_carry_q[LANES];
  logic [LOW_KEPT:0] re_low_q[LANES];
  logic [SUM_HIGH_WIDTH-1:0] im_sum_q[LANES];
  logic [SUM_HIGH_WIDTH-1:0] im_carry_q[LANES];
  logic [LOW_KEPT:0] im_low_q[LANES];
  logic signed [ROUNDED_WIDTH-1:0] rounded_re[LANES];
  logic signed [ROUNDED_WIDTH-1:0] rounded_im[LANES];
  pair_t branch_sum_q;
  logic [LANES-1:0] branch_sum_sat_q;

  // output gain
  logic signed [SAMPLE_WIDTH-1:0] gain_q;
  logic gain_clk;
  logic signed [GAIN_ROUNDED_WIDTH-1:0] scaled_re_q[LANES];
  logic signed [GAIN_ROUNDED_WIDTH-1:0] scaled_im_q[LANES];
  pair_t scale_ref_q;
  logic [LANES-1:0] scale_sat_q;
  pair_t out_data_q;
  pair_t ref_data_q;
  logic [LANES-1:0] out_sat_q;

  hmp_reset_leaves #(
      .LEAVES(RESET_LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign control_rst_n = leaf_rst_n[CONTROL_LEAF];
  assign datapath_rst_n = leaf_rst_n[DATAPATH_LEAF];

  // lut window slave
  assign win_branch = lut_win.addr[WIN_ADDR_WIDTH-1:WIN_ENTRY_WIDTH];
  assign win_entry = lut_win.addr[WIN_ENTRY_WIDTH-1:0];
  assign win_in_range = (32'(win_branch) < BRANCHES) && (32'(win_entry) < LUT_ENTRIES);

  // a request that meets the copy cycle is taken in the next cycle
  assign win_take = control_rst_n && lut_win.req && !win_ack_q && !swap_do_q;
  assign lut_write = win_take && lut_win.write && win_in_range;

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      win_ack_q <= 1'b0;
      win_err_q <= 1'b0;
    end else begin
      win_ack_q <= win_take;
      win_err_q <= win_take && !(lut_win.write && win_in_range);
    end
  end

  assign lut_win.ack   = win_ack_q;
  assign lut_win.err   = win_err_q;
  assign lut_win.rdata = '0;

  // write tracking, and the stale mark of the build port
  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      written_q <= '0;
      stale_q   <= 1'b1;
    end else if (lut_build.mark_stale) begin
      written_q <= '0;
      stale_q   <= 1'b1;
    end else begin
      if (lut_write) begin
        written_q[win_branch[$clog2(BRANCHES)-1:0]][win_entry[INDEX_WIDTH-1:0]] <= 1'b1;
      end
      if ((&written_q) || lut_build.build_pass) begin
        stale_q <= 1'b0;
      end
    end
  end

  // shadow writes of the build port, which never meet a window write
  assign build_write = control_rst_n && lut_build.write;

  // A shadow write is registered here, a cycle ahead of the arrays, so that only a wire
  // reaches the write data copies of every array. The enables keep their reset and are gated
  // with the control leaf, so no gate opens in or just after reset. The data and index need
  // neither. The copy cycle never follows a cycle with a write, because the swap waits for a
  // cycle without a window request or build write, so no shadow latch opens at the edge where
  // the copy latches close.
  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      shadow_write_q <= '0;
    end else begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        shadow_write_q[branch] <= (lut_write && (win_branch == WIN_BRANCH_WIDTH'(branch))) ||
            (build_write && (32'(lut_build.branch) == branch));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lut_build.write) begin
      shadow_index_q <= lut_build.entry[INDEX_WIDTH-1:0];
      shadow_data_q  <= lut_build.wdata;
    end else begin
      shadow_index_q <= win_entry[INDEX_WIDTH-1:0];
      shadow_data_q  <= {lut_win.wdata[WIN_Q_OFFSET+:LUT_WIDTH], lut_win.wdata[LUT_WIDTH-1:0]};
    end
  end

  // bits [15:14] and [31:30] of a window word are ignored
  logic unused_build_entry;
  logic unused_win_bits;
  assign unused_build_entry = ^lut_build.entry;
  assign unused_win_bits = ^{lut_win.wdata[WIN_Q_OFFSET-1:LUT_WIDTH],
      lut_win.wdata[31:WIN_Q_OFFSET+LUT_WIDTH]};

  // swap, never in a cycle with a window request or a build write
  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      swap_do_q <= 1'b0;
      swap_pending_q <= 1'b0;
      active_valid_q <= 1'b0;
    end else begin
      swap_do_q <= (cfg.swap_req || lut_build.swap_req) && !swap_do_q && !lut_win.req &&
          !lut_build.write;
      swap_pending_q <= (swap_do_q || swap_pending_q) && !ctrl_q[STAGE_INDEX].valid;
      if (swap_do_q) begin
        active_valid_q <= 1'b1;
      end
    end
  end

  assign cfg.swap_ack = swap_do_q;
  assign lut_build.swap_ack = swap_do_q;
  assign cfg.active_valid = active_valid_q;
  assign cfg.stale = stale_q;

  // Index, weight and the sample pair beside them. The index starts from the input register,
  // not from the stage-2 CFR output, which is placed across the die.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_index
    hmp_dpd_index #(
        .LUT_ENTRIES(LUT_ENTRIES)
    ) u_index (
        .clk(clk),
        .sample(x_q[STAGE_INPUT][lane]),
        .even_index(even_index[1-lane]),
        .odd_index(odd_index[1-lane]),
        .odd_weight(odd_weight[1-lane])
    );
  end

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      for (int stage = 1; stage <= STAGE_OUT; stage++) begin
        ctrl_q[stage] <= '0;
      end
    end else begin
      ctrl_q[1] <= '{valid: in.valid, mark: in.mark, first: 1'b0, enable: 1'b0};
      for (int stage = 2; stage <= STAGE_OUT; stage++) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
      ctrl_q[STAGE_READ].first  <= ctrl_q[STAGE_INDEX].valid && (swap_do_q || swap_pending_q);
      ctrl_q[STAGE_READ].enable <= cfg.enable;
    end
  end

  always_ff @(posedge clk) begin
    x_q[1] <= in.data;
    for (int stage = 2; stage <= STAGE_LOOKUP; stage++) begin
      x_q[stage] <= x_q[stage-1];
    end
  end

  // Index history of the earlier samples. It holds between pairs, and on a gated clock
  // rather than an enable per flop.
  for (genvar position = 2; position < WINDOW; position++) begin : g_index_window
    assign even_index[position] = even_history_q[position-2];
    assign odd_index[position]  = odd_history_q[position-2];
    assign odd_weight[position] = weight_history_q[position-2];
  end

  hmp_clock_gate u_index_history_gate (
      .clk(clk),
      .enable(ctrl_q[STAGE_INDEX].valid || !datapath_rst_n),
      .gated_clk(index_history_clk)
  );

  always_ff @(posedge index_history_clk) begin
    for (int position = 0; position < MEM_DEPTH; position++) begin
      if (!datapath_rst_n) begin
        even_history_q[position] <= '0;
        odd_history_q[position] <= '0;
        weight_history_q[position] <= '0;
      end else begin
        even_history_q[position] <= even_index[position];
        odd_history_q[position] <= odd_index[position];
        weight_history_q[position] <= odd_weight[position];
      end
    end
  end

  // lut banks, two read ports each
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_lut
    logic [LANES-1:0][HALF_INDEX_WIDTH-1:0] even_port_index;
    logic [LANES-1:0][HALF_INDEX_WIDTH-1:0] odd_port_index;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_port
      assign even_port_index[lane] = even_index[read_position(lane, branch)];
      assign odd_port_index[lane]  = odd_index[read_position(lane, branch)];
    end

    hmp_lut_array #(
        .ENTRIES(LUT_ENTRIES),
        .WIDTH(ENTRY_WIDTH),
        .READ_PORTS(LANES),
        .RESET_LEAVES(LUT_LEAVES)
    ) u_lut (
        .clk(clk),
        .rst_n(control_rst_n),
        .latch_rst_n(leaf_rst_n[FIRST_LUT_LEAF+branch*LUT_LEAVES+:LUT_LEAVES]),
        .write_enable(shadow_write_q[branch] && control_rst_n),
        .write_index(shadow_index_q),
        .write_data(shadow_data_q),
        .copy(swap_do_q),
        .even_index(even_port_index),
        .odd_index(odd_port_index),
        .even_data(even_data[branch]),
        .odd_data(odd_data[branch])
    );
  end

  // Every read of both lanes is registered at one edge, with no logic after the read
  // multiplexers. In a copy cycle the latches open in the low phase, so this path has only
  // half a clock.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        even_read_q[lane][branch] <= even_data[branch][lane];
        odd_read_q[lane][branch]  <= odd_data[branch][lane];
      end
    end
  end

  // Every component of a lookup takes its own copy of its weight. A weight register shared
  // by a window position would drive the interpolation rows of every branch that reads it.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_weight
    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
      for (genvar component = 0; component < 2; component++) begin : g_component
        hmp_keep_reg #(
            .WIDTH(WEIGHT_WIDTH)
        ) u_weight_copy (
            .clk(clk),
            .d  (odd_weight[read_position(lane, branch)]),
            .q  (weight_read_q[lane][branch][component])
        );
      end
    end
  end

  // The difference to the odd entry is split at the fraction, and its low bits times the
  // weight are rounded, so the rows of the interpolation need no rounding.
  function automatic lookup_t lookup(logic signed [LUT_WIDTH-1:0] even_value,
                                     logic signed [LUT_WIDTH-1:0] odd_value,
                                     logic [WEIGHT_WIDTH-1:0] weight);
    logic signed [DELTA_WIDTH-1:0] delta;
    logic [FRACTION_BITS+WEIGHT_WIDTH-1:0] low_product;
    lookup_t result;
    delta = DELTA_WIDTH'(odd_value) - DELTA_WIDTH'(even_value);
    low_product = (FRACTION_BITS + WEIGHT_WIDTH)'(delta[FRACTION_BITS-1:0]) *
        (FRACTION_BITS + WEIGHT_WIDTH)'(weight);
    low_product = low_product + (FRACTION_BITS + WEIGHT_WIDTH)'(1 << (FRACTION_BITS - 1));
    result.base = even_value;
    result.delta_high = delta[DELTA_WIDTH-1:FRACTION_BITS];
    result.delta_low = low_product[FRACTION_BITS+:FRACTION_BITS];
    return result;
  endfunction

  // Rows of one interpolation: Lint = base + low + delta_high * weight. The weight reaches
  // 2^FRACTION_BITS only when its low bits are zero, so its top row is an and-or of the
  // shifts for its two top bits, which are never set together.
  function automatic void lint_rows(lookup_t value, logic [WEIGHT_WIDTH-1:0] weight,
                                    output logic signed [PREADD_WIDTH-1:0] rows[LINT_TERMS]);
    logic signed [PREADD_WIDTH-1:0] delta;
    delta   = PREADD_WIDTH'(value.delta_high);
    rows[0] = PREADD_WIDTH'(value.base);
    rows[1] = PREADD_WIDTH'({1'b0, value.delta_low});
    for (int row = 0; row < FRACTION_BITS - 1; row++) begin
      rows[row+2] = weight[row] ? (delta <<< row) : '0;
    end
    rows[FRACTION_BITS+1] = ({PREADD_WIDTH{weight[FRACTION_BITS]}} & (delta <<< FRACTION_BITS)) |
        ({PREADD_WIDTH{weight[FRACTION_BITS-1]}} & (delta <<< (FRACTION_BITS - 1)));
  endfunction

  // Interpolation of every lookup, one tree of rows and one adder per component. The value
  // fits LUT_WIDTH bits, so the tree is one bit wider and its top bit is dropped.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_interp
    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
      for (genvar component = 0; component < 2; component++) begin : g_component
        logic [PREADD_WIDTH-1:0] terms [LINT_TERMS];
        logic [PREADD_WIDTH-1:0] sum;
        logic [PREADD_WIDTH-1:0] carry;
        logic [PREADD_WIDTH-1:0] value;

        always_comb begin
          lookup_t looked_up;
          logic signed [PREADD_WIDTH-1:0] rows[LINT_TERMS];
          if (component == 0) begin
            looked_up = lookup(
              even_read_q[lane][branch].i,
              odd_read_q[lane][branch].i,
              weight_read_q[lane][branch][component]
            );
          end else begin
            looked_up = lookup(
              even_read_q[lane][branch].q,
              odd_read_q[lane][branch].q,
              weight_read_q[lane][branch][component]
            );
          end
          lint_rows(looked_up, weight_read_q[lane][branch][component], rows);
          for (int row = 0; row < LINT_TERMS; row++) begin
            terms[row] = rows[row];
          end
        end

        hmp_dpd_csa #(
            .WIDTH(PREADD_WIDTH),
            .TERMS(LINT_TERMS)
        ) u_csa (
            .terms(terms),
            .sum  (sum),
            .carry(carry)
        );

        assign value = sum + carry;

        always_ff @(posedge clk) begin
          interpolated_q[lane][branch][component] <= value[LUT_WIDTH-1:0];
        end

        logic unused_value_bit;
        assign unused_value_bit = value[PREADD_WIDTH-1];
      end
    end
  end

  // The gain of x(n), Lint_0 plus the cross-term gains, and the sum of its two components,
  // completed in this clock so that the products start in the next one.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_gain0
    logic [PREADD0_WIDTH-1:0] gain0_sum  [2];
    logic [PREADD0_WIDTH-1:0] gain0_carry[2];

    for (genvar component = 0; component < 2; component++) begin : g_component
      logic [PREADD0_WIDTH-1:0] gain0_terms[GAIN0_TERMS];

      for (genvar term = 0; term < GAIN0_TERMS; term++) begin : g_term
        localparam int unsigned BRANCH = (term == 0) ? 0 : MEM_DEPTH + term - 1;

        assign gain0_terms[term] = PREADD0_WIDTH'(interpolated_q[lane][BRANCH][component]);
      end

      hmp_dpd_csa #(
          .WIDTH(PREADD0_WIDTH),
          .TERMS(GAIN0_TERMS)
      ) u_gain0_csa (
          .terms(gain0_terms),
          .sum  (gain0_sum[component]),
          .carry(gain0_carry[component])
      );
    end

    logic [PREADD0_WIDTH-1:0] gain0_i;
    logic [PREADD0_WIDTH-1:0] gain0_q;
    logic [PREADD0_WIDTH-1:0] gain0_total_terms [4];
    logic [PREADD0_WIDTH-1:0] gain0_total_sum;
    logic [PREADD0_WIDTH-1:0] gain0_total_carry;
    logic [PREADD0_WIDTH-1:0] gain0_total;

    assign gain0_i = gain0_sum[0] + gain0_carry[0];
    assign gain0_q = gain0_sum[1] + gain0_carry[1];

    assign gain0_total_terms[0] = gain0_sum[0];
    assign gain0_total_terms[1] = gain0_carry[0];
    assign gain0_total_terms[2] = gain0_sum[1];
    assign gain0_total_terms[3] = gain0_carry[1];

    hmp_dpd_csa #(
        .WIDTH(PREADD0_WIDTH),
        .TERMS(4)
    ) u_gain0_total_csa (
        .terms(gain0_total_terms),
        .sum  (gain0_total_sum),
        .carry(gain0_total_carry)
    );

    assign gain0_total = gain0_total_sum + gain0_total_carry;

    // bypass is x(n) times unity through the same products
    always_ff @(posedge clk) begin
      if (ctrl_q[STAGE_LOOKUP].enable) begin
        gain0_i_q[lane] <= gain0_i[GAIN0_WIDTH-1:0];
        gain0_q_q[lane] <= gain0_q[GAIN0_WIDTH-1:0];
        gain0_total_q[lane] <= gain0_total;
      end else begin
        gain0_i_q[lane] <= BYPASS_GAIN;
        gain0_q_q[lane] <= '0;
        gain0_total_q[lane] <= PREADD0_WIDTH'(BYPASS_GAIN);
      end
    end

    logic unused_gain0_bits;
    assign unused_gain0_bits = gain0_i[PREADD0_WIDTH-1] ^ gain0_q[PREADD0_WIDTH-1];
  end

  // diagonal gains and the sum of their components, zero in bypass
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int m = 1; m < MEM_DEPTH; m++) begin
        if (ctrl_q[STAGE_LOOKUP].enable) begin
          lint_q[lane][m].i <= interpolated_q[lane][m][0];
          lint_q[lane][m].q <= interpolated_q[lane][m][1];
          lint_total_q[lane][m] <= PREADD_WIDTH'(interpolated_q[lane][m][0]) +
              PREADD_WIDTH'(interpolated_q[lane][m][1]);
        end else begin
          lint_q[lane][m] <= '0;
          lint_total_q[lane][m] <= '0;
        end
      end
    end
  end

  // sample window for the products, with a + b and b - a formed once per sample
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      x_operand[lane].i = x_q[STAGE_LOOKUP][lane].i;
      x_operand[lane].total = X_SUM_WIDTH'(x_q[STAGE_LOOKUP][lane].i) +
          X_SUM_WIDTH'(x_q[STAGE_LOOKUP][lane].q);
      x_operand[lane].difference = X_SUM_WIDTH'(x_q[STAGE_LOOKUP][lane].q) -
          X_SUM_WIDTH'(x_q[STAGE_LOOKUP][lane].i);
    end
  end

  always_ff @(posedge clk) begin
    x_operand_q <= x_operand;
  end

  assign x_window[0] = x_operand_q[1];
  assign x_window[1] = x_operand_q[0];
  for (genvar position = 2; position < X_WINDOW; position++) begin : g_x_window
    assign x_window[position] = x_history_q[position-2];
  end

  hmp_clock_gate u_x_history_gate (
      .clk(clk),
      .enable(ctrl_q[STAGE_GAIN].valid || !datapath_rst_n),
      .gated_clk(x_history_clk)
  );

  always_ff @(posedge x_history_clk) begin
    for (int position = 0; position < MEM_DEPTH - 1; position++) begin
      if (!datapath_rst_n) begin
        x_history_q[position] <= '0;
      end else begin
        x_history_q[position] <= x_window[position];
      end
    end
  end

  // Three-multiplier complex products x L = (a + jb)(c + jd) with k1 = a (c + d),
  // k2 = d (a + b) and k3 = c (b - a), so re = k1 - k2 and im = k1 + k3. The branch sum
  // takes k2 inverted and adds one borrow per product in its constant.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_product
    for (genvar m = 0; m < MEM_DEPTH; m++) begin : g_term
      localparam int unsigned POSITION = 1 - lane + m;

      // Every term reads its own copy of its window position, loaded from the same next value
      // on the same edge. A shared window register would drive the multipliers of two terms
      // through a long buffer tree.
      if (POSITION < 2) begin : g_pair_copy
        hmp_keep_reg #(
            .WIDTH($bits(x_operand_t))
        ) u_x_copy (
            .clk(clk),
            .d  (x_operand[1-POSITION]),
            .q  (x_term_q[lane][m])
        );
      end else begin : g_history_copy
        x_operand_t x_next;

        assign x_next = datapath_rst_n ? x_window[POSITION-2] : '0;

        hmp_keep_reg #(
            .WIDTH($bits(x_operand_t))
        ) u_x_copy (
            .clk(x_history_clk),
            .d  (x_next),
            .q  (x_term_q[lane][m])
        );
      end

      if (m == 0) begin : g_gain0
        logic signed [PRODUCT0_WIDTH-1:0] k1_q;
        logic signed [PRODUCT0_WIDTH-1:0] k2_q;
        logic signed [PRODUCT0_WIDTH-1:0] k3_q;

        always_ff @(posedge clk) begin
          k1_q <= x_term_q[lane][m].i * gain0_total_q[lane];
          k2_q <= gain0_q_q[lane] * x_term_q[lane][m].total;
          k3_q <= gain0_i_q[lane] * x_term_q[lane][m].difference;
        end

        assign re_terms[lane][2*m]   = SUM_WIDTH'(k1_q);
        assign re_terms[lane][2*m+1] = ~SUM_WIDTH'(k2_q);
        assign im_terms[lane][2*m]   = SUM_WIDTH'(k1_q);
        assign im_terms[lane][2*m+1] = SUM_WIDTH'(k3_q);
      end else begin : g_diagonal
        logic signed [PRODUCT_WIDTH-1:0] k1_q;
        logic signed [PRODUCT_WIDTH-1:0] k2_q;
        logic signed [PRODUCT_WIDTH-1:0] k3_q;

        always_ff @(posedge clk) begin
          k1_q <= x_term_q[lane][m].i * lint_total_q[lane][m];
          k2_q <= lint_q[lane][m].q * x_term_q[lane][m].total;
          k3_q <= lint_q[lane][m].i * x_term_q[lane][m].difference;
        end

        assign re_terms[lane][2*m]   = SUM_WIDTH'(k1_q);
        assign re_terms[lane][2*m+1] = ~SUM_WIDTH'(k2_q);
        assign im_terms[lane][2*m]   = SUM_WIDTH'(k1_q);
        assign im_terms[lane][2*m+1] = SUM_WIDTH'(k3_q);
      end
    end

    assign re_terms[lane][SUM_TERMS-1] = RE_CONSTANT;
    assign im_terms[lane][SUM_TERMS-1] = IM_CONSTANT;
  end

  // Branch sum in two clocks. The first reduces the terms to sum and carry words and adds
  // their low bits, of which only the bits from the rounding position on are kept, with the
  // carry out of the low part. The second adds the high words and that carry, then rounds
  // and saturates to v, or x in bypass.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sum
    logic [  SUM_WIDTH-1:0] re_sum;
    logic [  SUM_WIDTH-1:0] re_carry;
    logic [  SUM_WIDTH-1:0] im_sum;
    logic [  SUM_WIDTH-1:0] im_carry;
    logic [SUM_LOW_WIDTH:0] re_low;
    logic [SUM_LOW_WIDTH:0] im_low;

    hmp_dpd_csa #(
        .WIDTH(SUM_WIDTH),
        .TERMS(SUM_TERMS)
    ) u_re_csa (
        .terms(re_terms[lane]),
        .sum  (re_sum),
        .carry(re_carry)
    );

    hmp_dpd_csa #(
        .WIDTH(SUM_WIDTH),
        .TERMS(SUM_TERMS)
    ) u_im_csa (
        .terms(im_terms[lane]),
        .sum  (im_sum),
        .carry(im_carry)
    );

    assign re_low = (SUM_LOW_WIDTH + 1)'(re_sum[SUM_LOW_WIDTH-1:0]) +
        (SUM_LOW_WIDTH + 1)'(re_carry[SUM_LOW_WIDTH-1:0]);
    assign im_low = (SUM_LOW_WIDTH + 1)'(im_sum[SUM_LOW_WIDTH-1:0]) +
        (SUM_LOW_WIDTH + 1)'(im_carry[SUM_LOW_WIDTH-1:0]);

    always_ff @(posedge clk) begin
      re_sum_q[lane]   <= re_sum[SUM_WIDTH-1:SUM_LOW_WIDTH];
      re_carry_q[lane] <= re_carry[SUM_WIDTH-1:SUM_LOW_WIDTH];
      re_low_q[lane]   <= re_low[SUM_LOW_WIDTH:LUT_FRAC];
      im_sum_q[lane]   <= im_sum[SUM_WIDTH-1:SUM_LOW_WIDTH];
      im_carry_q[lane] <= im_carry[SUM_WIDTH-1:SUM_LOW_WIDTH];
      im_low_q[lane]   <= im_low[SUM_LOW_WIDTH:LUT_FRAC];
    end

    logic unused_low_bits;
    assign unused_low_bits = ^{re_low[LUT_FRAC-1:0], im_low[LUT_FRAC-1:0]};

    logic [SUM_HIGH_WIDTH-1:0] re_total;
    logic [SUM_HIGH_WIDTH-1:0] im_total;

    assign re_total = re_sum_q[lane] + re_carry_q[lane] + SUM_HIGH_WIDTH'(re_low_q[lane][LOW_KEPT]);
    assign im_total = im_sum_q[lane] + im_carry_q[lane] + SUM_HIGH_WIDTH'(im_low_q[lane][LOW_KEPT]);
    assign rounded_re[lane] = {re_total, re_low_q[lane][LOW_KEPT-1:0]};
    assign rounded_im[lane] = {im_total, im_low_q[lane][LOW_KEPT-1:0]};
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      branch_sum_q[lane].i <= saturate(64'(rounded_re[lane]));
      branch_sum_q[lane].q <= saturate(64'(rounded_im[lane]));
      branch_sum_sat_q[lane] <= saturates(
          64'(rounded_re[lane])
      ) || saturates(
          64'(rounded_im[lane])
      );
    end
  end

  // Output gain, switched when the marked pair enters the branch-sum register. It holds
  // between commits on a gated clock.
  hmp_clock_gate u_gain_gate (
      .clk(clk),
      .enable((ctrl_q[STAGE_PARTIAL].valid && ctrl_q[STAGE_PARTIAL].mark) || !datapath_rst_n),
      .gated_clk(gain_clk)
  );

  always_ff @(posedge gain_clk) begin
    if (!datapath_rst_n) begin
      gain_q <= SAMPLE_WIDTH'(UNITY_GAIN);
    end else begin
      gain_q <= cfg.gain_out;
    end
  end

  function automatic logic signed [GAIN_ROUNDED_WIDTH-1:0] scale(sample_t gain, sample_t value);
    logic signed [GAIN_PRODUCT_WIDTH-1:0] product;
    product = gain * value + GAIN_HALF;
    return GAIN_ROUNDED_WIDTH'(product >>> GAIN_FRAC);
  endfunction

  // The product is registered before its saturation, because the gain register and
  // the saturated output do not fit in one clock.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      scaled_re_q[lane] <= scale(gain_q, branch_sum_q[lane].i);
      scaled_im_q[lane] <= scale(gain_q, branch_sum_q[lane].q);
    end
    scale_ref_q <= branch_sum_q;
    scale_sat_q <= branch_sum_sat_q;
  end

  // registered outputs, zero between pairs
  always_ff @(posedge clk) begin
    if (!datapath_rst_n || !ctrl_q[STAGE_SCALE].valid) begin
      out_data_q <= '0;
      ref_data_q <= '0;
      out_sat_q  <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        out_data_q[lane].i <= saturate(64'(scaled_re_q[lane]));
        out_data_q[lane].q <= saturate(64'(scaled_im_q[lane]));
        out_sat_q[lane] <= scale_sat_q[lane] || saturates(
            64'(scaled_re_q[lane])
        ) || saturates(
            64'(scaled_im_q[lane])
        );
      end
      ref_data_q <= scale_ref_q;
    end
  end

  assign out.valid = ctrl_q[STAGE_OUT].valid;
  assign out.mark = ctrl_q[STAGE_OUT].mark;
  assign out.data = out_data_q;

  assign ref_out.valid = ctrl_q[STAGE_OUT].valid;
  assign ref_out.mark = ctrl_q[STAGE_OUT].mark;
  assign ref_out.data = ref_data_q;

  assign cfg.saturated = out_sat_q;
  assign cfg.commit_done = ctrl_q[STAGE_OUT].valid && ctrl_q[STAGE_OUT].mark;
  assign cfg.swap_mark = ctrl_q[STAGE_OUT].valid && ctrl_q[STAGE_OUT].first;
  assign cfg.out_valid = ctrl_q[STAGE_OUT].valid;

endmodule
