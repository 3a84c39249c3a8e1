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
  localparam int unsigned GRID_SHIFT = SAMPLE_WIDTH - 1 - INDEX_WIDTH;
  localparam int unsigned FRAC_WIDTH = GRID_SHIFT;
  localparam int unsigned MAG_WIDTH = SAMPLE_WIDTH;
  localparam int unsigned MAG_TOP_WIDTH = MAG_WIDTH - GRID_SHIFT;

  // lut window address fields
  localparam int unsigned WIN_ENTRY_WIDTH = 6;
  localparam int unsigned WIN_BRANCH_WIDTH = WIN_ADDR_WIDTH - WIN_ENTRY_WIDTH;

  // datapath widths
  localparam int unsigned DIFF_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned SLOPE_WIDTH = DIFF_WIDTH + FRAC_WIDTH;
  localparam int unsigned SLOPE_KEPT_WIDTH = SLOPE_WIDTH - GRID_SHIFT + 1;
  localparam int unsigned PREADD_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned DIAG_PRODUCT_WIDTH = SAMPLE_WIDTH + PREADD_WIDTH;
  localparam int unsigned CROSS_GAIN_WIDTH = SAMPLE_WIDTH + $clog2(MEM_DEPTH);
  localparam int unsigned CROSS_LSUM_WIDTH = SAMPLE_WIDTH + $clog2(BRANCHES);
  localparam int unsigned CROSS_PRODUCT_WIDTH = SAMPLE_WIDTH + CROSS_LSUM_WIDTH;
  localparam int unsigned SUM_WIDTH = 2 * SAMPLE_WIDTH + $clog2(BRANCHES) + 1;
  localparam int unsigned SUM_TERMS = BRANCHES + 3;
  localparam int unsigned ROUNDED_WIDTH = SUM_WIDTH - LUT_FRAC;
  localparam int unsigned GAIN_PRODUCT_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned GAIN_KEPT_WIDTH = GAIN_PRODUCT_WIDTH - GAIN_FRAC + 1;
  localparam int unsigned GAIN_ROUNDED_WIDTH = GAIN_PRODUCT_WIDTH - GAIN_FRAC;

  // one borrow per subtracted product, and the rounding half
  localparam logic [SUM_WIDTH-1:0] RE_CONSTANT = SUM_WIDTH'(32'((1 << (LUT_FRAC - 1)) + MEM_DEPTH + 1));
  localparam logic [SUM_WIDTH-1:0] IM_CONSTANT = SUM_WIDTH'(1 << (LUT_FRAC - 1));

  // stages after the magnitude, counted from its output
  localparam int unsigned STAGE_INDEX = 1;
  localparam int unsigned STAGE_LOOKUP = 2;
  localparam int unsigned STAGE_LINT = 5;
  localparam int unsigned STAGE_SUM = 8;
  localparam int unsigned STAGE_OUT = 11;

  typedef struct packed {
    logic valid;
    logic mark;
    logic first;
    logic enable;
  } pair_ctrl_t;

  typedef iq_t [LANES-1:0] pair_t;

  if ((MEM_DEPTH < 2) || (MEM_DEPTH > MAX_MEM_DEPTH)) begin : g_depth_check
    $error("hmp_dpd_act: MEM_DEPTH must be 2 to %0d", MAX_MEM_DEPTH);
  end
  if ((LUT_ENTRIES < 16) || (LUT_ENTRIES > 64) || ((1 << INDEX_WIDTH) != LUT_ENTRIES))
  begin : g_entries_check
    $error("hmp_dpd_act: LUT_ENTRIES must be a power of two from 16 to 64");
  end

  // diagonal branch m reads sample n - m, cross-term branch M + j reads sample n - j - 1
  function automatic int unsigned read_position(int unsigned lane, int unsigned branch);
    if (branch < MEM_DEPTH) begin
      return 1 - lane + branch;
    end
    return 2 - lane + branch - MEM_DEPTH;
  endfunction

  // lut window
  logic [WIN_BRANCH_WIDTH-1:0] win_branch;
  logic [WIN_ENTRY_WIDTH-1:0] win_entry;
  logic win_in_range;
  logic win_take;
  logic lut_write;
  logic win_ack_q;
  logic win_err_q;
  logic build_write;
  logic [INDEX_WIDTH-1:0] shadow_index;
  logic [IQ_WIDTH-1:0] shadow_data;

  // swap and status
  logic swap_do_q;
  logic swap_pending_q;
  logic active_valid_q;
  logic stale_q;
  logic [BRANCHES-1:0][LUT_ENTRIES-1:0] written_q;

  // magnitude
  logic [MAG_WIDTH-1:0] magnitude[LANES];
  pair_ctrl_t mag_ctrl;
  pair_t mag_pair;
  logic [MAG_WIDTH-1:0] mag_window[WINDOW];
  logic [MAG_WIDTH-1:0] mag_history_q[MEM_DEPTH];

  // control and sample delay lines
  pair_ctrl_t ctrl_q[1:STAGE_OUT];
  pair_t pair_q[1:STAGE_SUM];

  // index stage
  logic [HALF_INDEX_WIDTH-1:0] even_index[WINDOW];
  logic [HALF_INDEX_WIDTH-1:0] odd_index[WINDOW];
  logic [WINDOW-1:0] low_is_odd;
  logic [FRAC_WIDTH-1:0] frac_q[WINDOW];

  // lookup and interpolation
  logic [BRANCHES-1:0][LANES-1:0][IQ_WIDTH-1:0] even_data;
  logic [BRANCHES-1:0][LANES-1:0][IQ_WIDTH-1:0] odd_data;
  logic [BRANCHES-1:0][LANES-1:0] low_is_odd_port;
  iq_t low_q[LANES][BRANCHES];
  iq_t high_q[LANES][BRANCHES];
  logic [FRAC_WIDTH-1:0] look_frac_q[LANES][BRANCHES];
  iq_t diff_low_q[LANES][BRANCHES];
  logic signed [DIFF_WIDTH-1:0] diff_i_q[LANES][BRANCHES];
  logic signed [DIFF_WIDTH-1:0] diff_q_q[LANES][BRANCHES];
  logic signed [FRAC_WIDTH:0] diff_frac_q[LANES][BRANCHES];
  iq_t slope_low_q[LANES][BRANCHES];
  logic signed [SLOPE_KEPT_WIDTH-1:0] slope_i_q[LANES][BRANCHES];
  logic signed [SLOPE_KEPT_WIDTH-1:0] slope_q_q[LANES][BRANCHES];
  iq_t lint_q[LANES][BRANCHES];

  // operands of the complex products
  iq_t x_window[X_WINDOW];
  iq_t x_history_q[MEM_DEPTH-1];
  iq_t diag_x[LANES][MEM_DEPTH];
  logic signed [SAMPLE_WIDTH-1:0] x_re_q[LANES][MEM_DEPTH];
  logic signed [PREADD_WIDTH-1:0] x_sum_q[LANES][MEM_DEPTH];
  logic signed [PREADD_WIDTH-1:0] x_diff_q[LANES][MEM_DEPTH];
  logic signed [SAMPLE_WIDTH-1:0] diag_re_q[LANES][MEM_DEPTH];
  logic signed [SAMPLE_WIDTH-1:0] diag_im_q[LANES][MEM_DEPTH];
  logic signed [PREADD_WIDTH-1:0] diag_lsum_q[LANES][MEM_DEPTH];
  logic signed [CROSS_GAIN_WIDTH-1:0] cross_re_q[LANES];
  logic signed [CROSS_GAIN_WIDTH-1:0] cross_im_q[LANES];
  logic signed [CROSS_LSUM_WIDTH-1:0] cross_lsum_q[LANES];

  // products
  logic signed [DIAG_PRODUCT_WIDTH-1:0] diag_k1_q[LANES][MEM_DEPTH];
  logic signed [DIAG_PRODUCT_WIDTH-1:0] diag_k2_q[LANES][MEM_DEPTH];
  logic signed [DIAG_PRODUCT_WIDTH-1:0] diag_k3_q[LANES][MEM_DEPTH];
  logic signed [CROSS_PRODUCT_WIDTH-1:0] cross_k1_q[LANES];
  logic signed [CROSS_PRODUCT_WIDTH-1:0] cross_k2_q[LANES];
  logic signed [CROSS_PRODUCT_WIDTH-1:0] cross_k3_q[LANES];

  // branch sum in carry-save form
  logic [SUM_WIDTH-1:0] re_terms[LANES][SUM_TERMS];
  logic [SUM_WIDTH-1:0] im_terms[LANES][SUM_TERMS];
  logic [SUM_WIDTH-1:0] re_sum[LANES];
  logic [SUM_WIDTH-1:0] re_carry[LANES];
  logic [SUM_WIDTH-1:0] im_sum[LANES];
  logic [SUM_WIDTH-1:0] im_carry[LANES];
  logic [ROUNDED_WIDTH-1:0] re_sum_q[LANES];
  logic [ROUNDED_WIDTH-1:0] re_carry_q[LANES];
  logic [LANES-1:0] re_low_carry_q;
  logic [ROUNDED_WIDTH-1:0] im_sum_q[LANES];
  logic [ROUNDED_WIDTH-1:0] im_carry_q[LANES];
  logic [LANES-1:0] im_low_carry_q;

  // rounding and output gain
  logic signed [ROUNDED_WIDTH-1:0] rounded_re[LANES];
  logic signed [ROUNDED_WIDTH-1:0] rounded_im[LANES];
  logic [LANES-1:0] rounded_sat;
  pair_t branch_sum_q;
  logic [LANES-1:0] branch_sum_sat_q;
  logic signed [SAMPLE_WIDTH-1:0] gain_q;
  logic signed [GAIN_KEPT_WIDTH-1:0] gain_re_q[LANES];
  logic signed [GAIN_KEPT_WIDTH-1:0] gain_im_q[LANES];
  logic [LANES-1:0] gain_sat_q;
  pair_t gain_ref_q;
  logic signed [GAIN_ROUNDED_WIDTH-1:0] scaled_re[LANES];
  logic signed [GAIN_ROUNDED_WIDTH-1:0] scaled_im[LANES];
  logic [LANES-1:0] scaled_sat;
  pair_t out_data_q;
  pair_t ref_data_q;
  logic [LANES-1:0] out_sat_q;

  // lut window slave
  assign win_branch = lut_win.addr[WIN_ADDR_WIDTH-1:WIN_ENTRY_WIDTH];
  assign win_entry = lut_win.addr[WIN_ENTRY_WIDTH-1:0];
  assign win_in_range = (32'(win_branch) < BRANCHES) && (32'(win_entry) < LUT_ENTRIES);

  // A write that meets the copy cycle waits one cycle. Its shadow latch would open at the
  // edge where the copy latches close, a hold race on the copy path.
  assign win_take = rst_n && lut_win.req && !win_ack_q && !swap_do_q;
  assign lut_write = win_take && lut_win.write && win_in_range;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
    if (!rst_n) begin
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
  assign build_write = rst_n && lut_build.write;
  assign shadow_index = build_write ? lut_build.entry[INDEX_WIDTH-1:0] : win_entry[INDEX_WIDTH-1:0];
  assign shadow_data = build_write ? lut_build.wdata : lut_win.wdata;

  logic unused_build_entry;
  assign unused_build_entry = ^lut_build.entry;

  // swap, never in a cycle with a window request or a build write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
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

  // magnitude per lane, the pair and its mark ride along in lane 0
  hmp_magnitude #(
      .WIDTH(SAMPLE_WIDTH),
      .TAG_WIDTH(LANES * IQ_WIDTH + 1)
  ) u_magnitude_0 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in.valid),
      .in_i(in.data[0].i),
      .in_q(in.data[0].q),
      .in_tag({in.mark, in.data}),
      .out_valid(mag_ctrl.valid),
      .magnitude(magnitude[0]),
      .out_tag({mag_ctrl.mark, mag_pair})
  );

  assign mag_ctrl.first  = 1'b0;
  assign mag_ctrl.enable = 1'b0;

  logic lane_1_valid;
  logic lane_1_tag;

  hmp_magnitude #(
      .WIDTH(SAMPLE_WIDTH),
      .TAG_WIDTH(1)
  ) u_magnitude_1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .in_i(in.data[1].i),
      .in_q(in.data[1].q),
      .in_tag(1'b0),
      .out_valid(lane_1_valid),
      .magnitude(magnitude[1]),
      .out_tag(lane_1_tag)
  );

  logic unused_lane_1;
  assign unused_lane_1 = lane_1_valid ^ lane_1_tag;

  // delay lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGE_OUT; stage++) begin
        ctrl_q[stage] <= '0;
      end
    end else begin
      ctrl_q[1] <= mag_ctrl;
      for (int stage = 2; stage <= STAGE_OUT; stage++) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
      ctrl_q[STAGE_LOOKUP].first  <= ctrl_q[STAGE_INDEX].valid && (swap_do_q || swap_pending_q);
      ctrl_q[STAGE_LOOKUP].enable <= cfg.enable;
    end
  end

  always_ff @(posedge clk) begin
    pair_q[1] <= mag_pair;
    for (int stage = 2; stage <= STAGE_SUM; stage++) begin
      pair_q[stage] <= pair_q[stage-1];
    end
  end

  // magnitude window
  assign mag_window[0] = magnitude[1];
  assign mag_window[1] = magnitude[0];
  for (genvar position = 2; position < WINDOW; position++) begin : g_mag_window
    assign mag_window[position] = mag_history_q[position-2];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int position = 0; position < MEM_DEPTH; position++) begin
        mag_history_q[position] <= '0;
      end
    end else if (mag_ctrl.valid) begin
      for (int position = 0; position < MEM_DEPTH; position++) begin
        mag_history_q[position] <= mag_window[position];
      end
    end
  end

  // Index and fraction. A magnitude past the last grid point reads the last entry with a
  // zero fraction, which equals the last interval taken at its end, so the fraction needs
  // no extra bit.
  for (genvar position = 0; position < WINDOW; position++) begin : g_index
    logic [MAG_TOP_WIDTH-1:0] top;
    logic clamp;
    logic [INDEX_WIDTH-1:0] index;
    logic [FRAC_WIDTH-1:0] frac;
    logic [INDEX_WIDTH-1:0] even_entry;

    assign top = mag_window[position][MAG_WIDTH-1:GRID_SHIFT];
    assign clamp = top >= MAG_TOP_WIDTH'(LUT_ENTRIES - 1);
    assign index = clamp ? INDEX_WIDTH'(LUT_ENTRIES - 1) : top[INDEX_WIDTH-1:0];
    assign frac = clamp ? '0 : mag_window[position][GRID_SHIFT-1:0];
    assign even_entry = index + INDEX_WIDTH'(1);

    assign even_index[position] = even_entry[INDEX_WIDTH-1:1];
    assign odd_index[position] = index[INDEX_WIDTH-1:1];
    assign low_is_odd[position] = index[0];

    always_ff @(posedge clk) begin
      frac_q[position] <= frac;
    end

    logic unused_even_entry;
    assign unused_even_entry = even_entry[0];
  end

  // lut banks
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_lut
    logic [LANES-1:0][HALF_INDEX_WIDTH-1:0] even_index_q;
    logic [LANES-1:0][HALF_INDEX_WIDTH-1:0] odd_index_q;

    // Every read port has its own index and entry-order register, so a select net drives
    // one port only. Each bit is a one-bit register of its own with the keep attribute,
    // because synthesis splits a wider register into bits that lose the attribute and
    // merges the copies of ports that read the same position.
    for (genvar lane = 0; lane < LANES; lane++) begin : g_port
      localparam int unsigned POSITION = read_position(lane, branch);

      logic low_is_odd_q;

      for (genvar bit_index = 0; bit_index < HALF_INDEX_WIDTH; bit_index++) begin : g_bit
        logic even_bit;
        logic odd_bit;

        (* keep *)
        always_ff @(posedge clk) begin
          even_bit <= even_index[POSITION][bit_index];
        end

        (* keep *)
        always_ff @(posedge clk) begin
          odd_bit <= odd_index[POSITION][bit_index];
        end

        assign even_index_q[lane][bit_index] = even_bit;
        assign odd_index_q[lane][bit_index]  = odd_bit;
      end

      (* keep *)
      always_ff @(posedge clk) begin
        low_is_odd_q <= low_is_odd[POSITION];
      end

      assign low_is_odd_port[branch][lane] = low_is_odd_q;
    end

    hmp_lut_array #(
        .ENTRIES(LUT_ENTRIES),
        .WIDTH(IQ_WIDTH),
        .READ_PORTS(LANES)
    ) u_lut (
        .clk(clk),
        .rst_n(rst_n),
        .write_enable((lut_write && (win_branch == WIN_BRANCH_WIDTH'(branch))) ||
                      (build_write && (32'(lut_build.branch) == branch))),
        .write_index(shadow_index),
        .write_data(shadow_data),
        .copy(swap_do_q),
        .even_index(even_index_q),
        .odd_index(odd_index_q),
        .even_data(even_data[branch]),
        .odd_data(odd_data[branch])
    );
  end

  // every lookup of both lanes in this one stage, put in entry order as it is taken
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        if (low_is_odd_port[branch][lane]) begin
          low_q[lane][branch]  <= odd_data[branch][lane];
          high_q[lane][branch] <= even_data[branch][lane];
        end else begin
          low_q[lane][branch]  <= even_data[branch][lane];
          high_q[lane][branch] <= odd_data[branch][lane];
        end
        look_frac_q[lane][branch] <= frac_q[read_position(lane, branch)];
      end
    end
  end

  // fraction per lookup, kept apart to split its fan-out
  (* keep *)
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        diff_frac_q[lane][branch] <= {1'b0, look_frac_q[lane][branch]};
      end
    end
  end

  // linear interpolation
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        diff_i_q[lane][branch] <= DIFF_WIDTH'(high_q[lane][branch].i) - DIFF_WIDTH'(low_q[lane][branch].i);
        diff_q_q[lane][branch] <= DIFF_WIDTH'(high_q[lane][branch].q) - DIFF_WIDTH'(low_q[lane][branch].q);
        diff_low_q[lane][branch] <= low_q[lane][branch];

        slope_i_q[lane][branch] <= slope_top(diff_i_q[lane][branch], diff_frac_q[lane][branch]);
        slope_q_q[lane][branch] <= slope_top(diff_q_q[lane][branch], diff_frac_q[lane][branch]);
        slope_low_q[lane][branch] <= diff_low_q[lane][branch];

        lint_q[lane][branch].i <= interpolate(slope_low_q[lane][branch].i, slope_i_q[lane][branch]);
        lint_q[lane][branch].q <= interpolate(slope_low_q[lane][branch].q, slope_q_q[lane][branch]);
      end
    end
  end

  // Rounding at bit s needs only the product bits from s - 1 up: round(p, s) is
  // (p[top:s-1] + 1) >> 1.
  function automatic logic signed [SLOPE_KEPT_WIDTH-1:0] slope_top(
      logic signed [DIFF_WIDTH-1:0] diff, logic signed [FRAC_WIDTH:0] frac);
    logic signed [SLOPE_WIDTH-1:0] product;
    product = diff * frac;
    return SLOPE_KEPT_WIDTH'(product >>> (GRID_SHIFT - 1));
  endfunction

  function automatic sample_t interpolate(sample_t low, logic signed [SLOPE_KEPT_WIDTH-1:0] slope);
    logic signed [SLOPE_KEPT_WIDTH-1:0] based;
    based = (SLOPE_KEPT_WIDTH'(low) <<< 1) | SLOPE_KEPT_WIDTH'(1);
    return SAMPLE_WIDTH'((based + slope) >>> 1);
  endfunction

  // sample window for the diagonal products
  assign x_window[0] = pair_q[STAGE_LINT][1];
  assign x_window[1] = pair_q[STAGE_LINT][0];
  for (genvar position = 2; position < X_WINDOW; position++) begin : g_x_window
    assign x_window[position] = x_history_q[position-2];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int position = 0; position < MEM_DEPTH - 1; position++) begin
        x_history_q[position] <= '0;
      end
    end else if (ctrl_q[STAGE_LINT].valid) begin
      for (int position = 0; position < MEM_DEPTH - 1; position++) begin
        x_history_q[position] <= x_window[position];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_diag_x
    for (genvar m = 0; m < MEM_DEPTH; m++) begin : g_term
      assign diag_x[lane][m] = x_window[read_position(lane, m)];
    end
  end

  // Three-multiplier complex products x L = (a + jb)(c + jd) with k1 = a (c + d),
  // k2 = d (a + b) and k3 = c (b - a), so re = k1 - k2 and im = k1 + k3. Only c + d
  // waits for the interpolation, and the cross-term branches share x(n) with branch 0.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int m = 0; m < MEM_DEPTH; m++) begin
        x_re_q[lane][m] <= diag_x[lane][m].i;
        x_sum_q[lane][m] <= PREADD_WIDTH'(diag_x[lane][m].i) + PREADD_WIDTH'(diag_x[lane][m].q);
        x_diff_q[lane][m] <= PREADD_WIDTH'(diag_x[lane][m].q) - PREADD_WIDTH'(diag_x[lane][m].i);
        diag_re_q[lane][m] <= lint_q[lane][m].i;
        diag_im_q[lane][m] <= lint_q[lane][m].q;
        diag_lsum_q[lane][m] <= PREADD_WIDTH'(lint_q[lane][m].i) + PREADD_WIDTH'(lint_q[lane][m].q);
      end
    end
  end

  // cross-term gains summed before their one product with x(n)
  for (genvar lane = 0; lane < LANES; lane++) begin : g_cross_gain
    logic [CROSS_GAIN_WIDTH-1:0] re_terms_lane[MEM_DEPTH];
    logic [CROSS_GAIN_WIDTH-1:0] im_terms_lane[MEM_DEPTH];
    logic [CROSS_LSUM_WIDTH-1:0] lsum_terms_lane[BRANCHES];
    logic [CROSS_GAIN_WIDTH-1:0] re_sum_lane;
    logic [CROSS_GAIN_WIDTH-1:0] re_carry_lane;
    logic [CROSS_GAIN_WIDTH-1:0] im_sum_lane;
    logic [CROSS_GAIN_WIDTH-1:0] im_carry_lane;
    logic [CROSS_LSUM_WIDTH-1:0] lsum_sum_lane;
    logic [CROSS_LSUM_WIDTH-1:0] lsum_carry_lane;

    for (genvar j = 0; j < MEM_DEPTH; j++) begin : g_term
      assign re_terms_lane[j] = CROSS_GAIN_WIDTH'(lint_q[lane][MEM_DEPTH+j].i);
      assign im_terms_lane[j] = CROSS_GAIN_WIDTH'(lint_q[lane][MEM_DEPTH+j].q);
      assign lsum_terms_lane[2*j] = CROSS_LSUM_WIDTH'(lint_q[lane][MEM_DEPTH+j].i);
      assign lsum_terms_lane[2*j+1] = CROSS_LSUM_WIDTH'(lint_q[lane][MEM_DEPTH+j].q);
    end

    hmp_dpd_csa #(
        .WIDTH(CROSS_GAIN_WIDTH),
        .TERMS(MEM_DEPTH)
    ) u_re_csa (
        .terms(re_terms_lane),
        .sum  (re_sum_lane),
        .carry(re_carry_lane)
    );

    hmp_dpd_csa #(
        .WIDTH(CROSS_GAIN_WIDTH),
        .TERMS(MEM_DEPTH)
    ) u_im_csa (
        .terms(im_terms_lane),
        .sum  (im_sum_lane),
        .carry(im_carry_lane)
    );

    hmp_dpd_csa #(
        .WIDTH(CROSS_LSUM_WIDTH),
        .TERMS(BRANCHES)
    ) u_lsum_csa (
        .terms(lsum_terms_lane),
        .sum  (lsum_sum_lane),
        .carry(lsum_carry_lane)
    );

    always_ff @(posedge clk) begin
      cross_re_q[lane]   <= re_sum_lane + re_carry_lane;
      cross_im_q[lane]   <= im_sum_lane + im_carry_lane;
      cross_lsum_q[lane] <= lsum_sum_lane + lsum_carry_lane;
    end
  end

  // products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int m = 0; m < MEM_DEPTH; m++) begin
        diag_k1_q[lane][m] <= x_re_q[lane][m] * diag_lsum_q[lane][m];
        diag_k2_q[lane][m] <= diag_im_q[lane][m] * x_sum_q[lane][m];
        diag_k3_q[lane][m] <= diag_re_q[lane][m] * x_diff_q[lane][m];
      end

      cross_k1_q[lane] <= x_re_q[lane][0] * cross_lsum_q[lane];
      cross_k2_q[lane] <= cross_im_q[lane] * x_sum_q[lane][0];
      cross_k3_q[lane] <= cross_re_q[lane] * x_diff_q[lane][0];
    end
  end

  // exact branch sum, one carry-save tree per component with the rounding half folded in
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sum
    for (genvar m = 0; m < MEM_DEPTH; m++) begin : g_term
      assign re_terms[lane][2*m]   = SUM_WIDTH'(diag_k1_q[lane][m]);
      assign re_terms[lane][2*m+1] = ~SUM_WIDTH'(diag_k2_q[lane][m]);
      assign im_terms[lane][2*m]   = SUM_WIDTH'(diag_k1_q[lane][m]);
      assign im_terms[lane][2*m+1] = SUM_WIDTH'(diag_k3_q[lane][m]);
    end

    assign re_terms[lane][BRANCHES]   = SUM_WIDTH'(cross_k1_q[lane]);
    assign re_terms[lane][BRANCHES+1] = ~SUM_WIDTH'(cross_k2_q[lane]);
    assign re_terms[lane][BRANCHES+2] = RE_CONSTANT;
    assign im_terms[lane][BRANCHES]   = SUM_WIDTH'(cross_k1_q[lane]);
    assign im_terms[lane][BRANCHES+1] = SUM_WIDTH'(cross_k3_q[lane]);
    assign im_terms[lane][BRANCHES+2] = IM_CONSTANT;

    hmp_dpd_csa #(
        .WIDTH(SUM_WIDTH),
        .TERMS(SUM_TERMS)
    ) u_re_csa (
        .terms(re_terms[lane]),
        .sum  (re_sum[lane]),
        .carry(re_carry[lane])
    );

    hmp_dpd_csa #(
        .WIDTH(SUM_WIDTH),
        .TERMS(SUM_TERMS)
    ) u_im_csa (
        .terms(im_terms[lane]),
        .sum  (im_sum[lane]),
        .carry(im_carry[lane])
    );
  end

  // the bits below the rounding point are resolved here and leave only their carry
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      re_sum_q[lane] <= re_sum[lane][SUM_WIDTH-1:LUT_FRAC];
      re_carry_q[lane] <= re_carry[lane][SUM_WIDTH-1:LUT_FRAC];
      re_low_carry_q[lane] <= low_carry(re_sum[lane][LUT_FRAC-1:0], re_carry[lane][LUT_FRAC-1:0]);
      im_sum_q[lane] <= im_sum[lane][SUM_WIDTH-1:LUT_FRAC];
      im_carry_q[lane] <= im_carry[lane][SUM_WIDTH-1:LUT_FRAC];
      im_low_carry_q[lane] <= low_carry(im_sum[lane][LUT_FRAC-1:0], im_carry[lane][LUT_FRAC-1:0]);
    end
  end

  function automatic logic low_carry(logic [LUT_FRAC-1:0] sum, logic [LUT_FRAC-1:0] carry);
    logic [LUT_FRAC:0] low;
    low = (LUT_FRAC + 1)'(sum) + (LUT_FRAC + 1)'(carry);
    return low[LUT_FRAC];
  endfunction

  // v, or x in bypass
  for (genvar lane = 0; lane < LANES; lane++) begin : g_round
    logic signed [GAIN_KEPT_WIDTH-1:0] gain_re_biased;
    logic signed [GAIN_KEPT_WIDTH-1:0] gain_im_biased;

    assign rounded_re[lane] = re_sum_q[lane] + re_carry_q[lane] + ROUNDED_WIDTH'(re_low_carry_q[lane]);
    assign rounded_im[lane] = im_sum_q[lane] + im_carry_q[lane] + ROUNDED_WIDTH'(im_low_carry_q[lane]);

    assign gain_re_biased = gain_re_q[lane] + GAIN_KEPT_WIDTH'(1);
    assign gain_im_biased = gain_im_q[lane] + GAIN_KEPT_WIDTH'(1);
    assign scaled_re[lane] = gain_re_biased[GAIN_KEPT_WIDTH-1:1];
    assign scaled_im[lane] = gain_im_biased[GAIN_KEPT_WIDTH-1:1];

    assign rounded_sat[lane] = saturates(64'(rounded_re[lane])) || saturates(64'(rounded_im[lane]));
    assign scaled_sat[lane] = saturates(64'(scaled_re[lane])) || saturates(64'(scaled_im[lane]));

    logic unused_low_bits;
    assign unused_low_bits = gain_re_biased[0] ^ gain_im_biased[0];
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (ctrl_q[STAGE_SUM].enable) begin
        branch_sum_q[lane].i   <= saturate(64'(rounded_re[lane]));
        branch_sum_q[lane].q   <= saturate(64'(rounded_im[lane]));
        branch_sum_sat_q[lane] <= rounded_sat[lane];
      end else begin
        branch_sum_q[lane] <= pair_q[STAGE_SUM][lane];
        branch_sum_sat_q[lane] <= 1'b0;
      end
    end
  end

  // output gain, switched when the marked pair enters the gain stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_q <= SAMPLE_WIDTH'(UNITY_GAIN);
    end else if (ctrl_q[STAGE_SUM].valid && ctrl_q[STAGE_SUM].mark) begin
      gain_q <= cfg.gain_out;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      gain_re_q[lane] <= gain_top(gain_q, branch_sum_q[lane].i);
      gain_im_q[lane] <= gain_top(gain_q, branch_sum_q[lane].q);
    end
    gain_sat_q <= branch_sum_sat_q;
    gain_ref_q <= branch_sum_q;
  end

  function automatic logic signed [GAIN_KEPT_WIDTH-1:0] gain_top(sample_t gain, sample_t value);
    logic signed [GAIN_PRODUCT_WIDTH-1:0] product;
    product = gain * value;
    return GAIN_KEPT_WIDTH'(product >>> (GAIN_FRAC - 1));
  endfunction

  // registered outputs, zero between pairs
  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl_q[STAGE_OUT-1].valid) begin
      out_data_q <= '0;
      ref_data_q <= '0;
      out_sat_q  <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        out_data_q[lane].i <= saturate(64'(scaled_re[lane]));
        out_data_q[lane].q <= saturate(64'(scaled_im[lane]));
        out_sat_q[lane] <= gain_sat_q[lane] || scaled_sat[lane];
      end
      ref_data_q <= gain_ref_q;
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
