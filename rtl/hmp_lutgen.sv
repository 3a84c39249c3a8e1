module hmp_lutgen #(
    parameter int unsigned MEM_DEPTH   = 4,
    parameter int unsigned LUT_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    hmp_phase_if.phase phase,
    hmp_adapt_cfg_if.lutgen cfg,
    hmp_ram_port_if.master gram_ram,
    hmp_mac_if.client mac,
    hmp_lut_if.gen lut
);

  import hmp_pkg::*;

  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;
  localparam int unsigned COEFS = COEF_PER_BRANCH * BRANCHES;
  localparam int unsigned INDEX_WIDTH = $clog2(LUT_ENTRIES);
  localparam int unsigned GRID_SHIFT = SAMPLE_WIDTH - 1 - INDEX_WIDTH;
  localparam int unsigned BRANCH_WIDTH = $clog2(BRANCHES);
  // the Horner loop is SLOTS clocks: issue, array, product, sum and the loop delay
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);
  localparam int unsigned BRANCH_SLOTS = (BRANCHES > 4) ? 8 : 4;
  localparam int unsigned BRANCH_SLOT_WIDTH = $clog2(BRANCH_SLOTS);
  localparam int unsigned GROUPS = LUT_ENTRIES * BRANCH_SLOTS / SLOTS;
  localparam int unsigned GROUP_WIDTH = $clog2(GROUPS);
  localparam int unsigned ROUNDS = 5;
  localparam int unsigned LAST_ROUND = ROUNDS - 1;
  localparam int unsigned ROUND_WIDTH = $clog2(ROUNDS);
  localparam int unsigned HORNER_FRAC = 15;
  localparam int unsigned ENTRY_SHIFT = VEC_FRAC - LUT_FRAC;
  localparam int unsigned VALUE_WIDTH = VEC_WIDTH + 2;
  localparam int unsigned PRODUCT_WIDTH = VALUE_WIDTH + SAMPLE_WIDTH + 1;
  localparam int unsigned ENTRY_WIDTH = VALUE_WIDTH - ENTRY_SHIFT;
  localparam int unsigned GAIN_SUM_WIDTH = LUT_WIDTH + BRANCH_WIDTH;
  localparam int unsigned BOUND_ALIGN = GAIN_FRAC - LUT_FRAC;
  localparam int unsigned GAIN_SQUARE_WIDTH = 2 * GAIN_SUM_WIDTH + 2 * BOUND_ALIGN;
  localparam int unsigned BOUND_SQUARE_WIDTH = 2 * GAIN_BOUND_WIDTH;
  localparam int unsigned BOUND_LOW_WIDTH = 16;
  localparam int unsigned PIECE_WIDTH = 16;
  localparam int unsigned HOLD_WIDTH = SAMPLE_WIDTH + 2;
  localparam int unsigned MARGIN_WIDTH = SAMPLE_WIDTH + 4;
  localparam int unsigned PRODUCT_STAGE = MAC_LATENCY + 1;
  localparam int unsigned SUM_STAGE = MAC_LATENCY + 2;
  localparam int unsigned TAG_STAGES = SUM_STAGE + 1;
  localparam int unsigned LOOP_DELAY = SLOTS - SUM_STAGE - 1;
  localparam int unsigned READ_STAGE = PRODUCT_STAGE - RAM_READ_LATENCY - 2;
  localparam int unsigned CHECK_STAGE = SUM_STAGE + MAC_LATENCY + 2;
  localparam int unsigned COPY_STEPS = 4;
  localparam int unsigned DRAIN_CYCLES = CHECK_STAGE;
  localparam int unsigned NEW_BASE = GRAM_VEC_BASE + VEC_NEW * 32;
  localparam int unsigned CUR_BASE = GRAM_VEC_BASE + VEC_CUR * 32;

  typedef enum logic [3:0] {
    IDLE,
    SETUP,
    RUN,
    DRAIN,
    DECIDE,
    WAIT_GRANT,
    SWAP,
    COPY,
    SWAPPED
  } state_e;

  typedef logic signed [VALUE_WIDTH-1:0] value_t;

  typedef struct packed {
    logic valid;
    logic read;
    logic zero_addend;
    logic output_round;
    logic first_branch;
    logic last_branch;
    logic [BRANCH_WIDTH-1:0] branch;
    logic [1:0] order;
    logic [INDEX_WIDTH-1:0] entry;
  } step_t;

  typedef enum logic [1:0] {
    CHECK_NONE,
    CHECK_BOUND,
    CHECK_GAIN
  } check_e;

  if ((LUT_ENTRIES < 16) || (LUT_ENTRIES > 64) || ((1 << INDEX_WIDTH) != LUT_ENTRIES))
  begin : g_entries_check
    $error("hmp_lutgen: LUT_ENTRIES must be a power of two from 16 to 64");
  end

  // reset leaves
  localparam int unsigned LEAVES = 2;
  localparam int unsigned LEAF_SEQUENCE = 0;
  localparam int unsigned LEAF_PIPELINE = 1;

  logic [LEAVES-1:0] leaf_rst_n;
  logic sequence_rst_n;
  logic pipeline_rst_n;

  state_e state_q;
  logic abort_taken;
  logic abort_acked_q;
  logic flush;

  // position of the step being selected
  logic [GROUP_WIDTH-1:0] group_q;
  logic [ROUND_WIDTH-1:0] round_q;
  logic [SLOT_WIDTH-1:0] slot_q;
  logic [BRANCH_SLOT_WIDTH-1:0] slot_branch;
  logic slot_used;
  logic cross_branch;
  logic step_valid;
  logic first_step;
  logic [INDEX_WIDTH-1:0] entry;
  step_t step;

  // coefficient reads
  logic ram_enable_q;
  logic ram_write_q;
  logic [GRAM_ADDR_WIDTH-1:0] ram_addr_q;
  logic [GRAM_DATA_WIDTH-1:0] read_q;

  // horner loop
  value_t select_re;
  value_t select_im;
  logic [SAMPLE_WIDTH-1:0] grid;
  logic [SAMPLE_WIDTH-1:0] point_x;
  logic [HOLD_WIDTH-1:0] margin;
  logic [HOLD_WIDTH-1:0] hold_q;
  value_t issue_re_q;
  value_t issue_im_q;
  logic [SAMPLE_WIDTH-1:0] issue_grid_q;
  step_t tag_q[TAG_STAGES];
  logic signed [PRODUCT_WIDTH-1:0] product_re_q;
  logic signed [PRODUCT_WIDTH-1:0] product_im_q;
  value_t next_re_q;
  value_t next_im_q;
  value_t loop_re_q[LOOP_DELAY];
  value_t loop_im_q[LOOP_DELAY];

  // entries and checks
  logic signed [ENTRY_WIDTH-1:0] entry_re;
  logic signed [ENTRY_WIDTH-1:0] entry_im;
  logic entry_overflow;
  logic signed [GAIN_SUM_WIDTH-1:0] gain_re_q;
  logic signed [GAIN_SUM_WIDTH-1:0] gain_im_q;
  logic signed [GAIN_SUM_WIDTH-1:0] total_re;
  logic signed [GAIN_SUM_WIDTH-1:0] total_im;
  check_e square_kind_q;
  logic signed [MAC_WIDTH-1:0] square_re_q;
  logic signed [MAC_WIDTH-1:0] square_im_q;
  check_e check_q[MAC_LATENCY];
  logic [BOUND_SQUARE_WIDTH-1:0] bound_square;
  logic [BOUND_SQUARE_WIDTH-1:0] bound_square_q;
  logic [GAIN_SQUARE_WIDTH-1:0] gain_square;
  logic overflow_q;
  logic gain_fail_q;
  logic [$clog2(DRAIN_CYCLES+1)-1:0] drain_q;
  logic [$clog2(COEFS+1)-1:0] copy_index_q;
  logic [$clog2(COPY_STEPS)-1:0] copy_step_q;

  // handshake outputs
  logic done_q;
  logic reject_q;
  reject_e reason_q;
  logic abort_ack_q;
  logic mark_stale_q;
  logic build_pass_q;
  logic swap_req_q;
  logic swapped_q;
  logic lut_write_q;
  logic [BRANCH_WIDTH-1:0] lut_branch_q;
  logic [INDEX_WIDTH-1:0] lut_entry_q;
  logic [2*LUT_WIDTH-1:0] lut_wdata_q;

  hmp_reset_leaves #(
      .LEAVES(LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign sequence_rst_n = leaf_rst_n[LEAF_SEQUENCE];
  assign pipeline_rst_n = leaf_rst_n[LEAF_PIPELINE];

  // an abort after the grant lets the swap and the copy finish
  assign abort_taken = phase.abort && !abort_acked_q && (state_q != SWAP) && (state_q != COPY)
      && (state_q != SWAPPED);
  assign flush = abort_taken;

  // Every slot of the loop holds one branch of one grid point. A cross-term branch takes
  // its five steps in rounds 0 to 4, a diagonal branch its four in rounds 1 to 4, so every
  // entry of a point leaves in round 4, one a clock, and the gain sum is a running total.
  assign slot_branch = slot_q[BRANCH_SLOT_WIDTH-1:0];
  assign slot_used = 32'(slot_branch) < BRANCHES;
  assign cross_branch = 32'(slot_branch) >= MEM_DEPTH;
  assign step_valid = (state_q == RUN) && slot_used && (cross_branch || (round_q != '0));
  assign first_step = cross_branch ? (round_q == '0) : (round_q == ROUND_WIDTH'(1));
  assign entry = INDEX_WIDTH'({group_q, slot_q} >> BRANCH_SLOT_WIDTH);

  always_comb begin
    step = '0;
    step.valid = step_valid;
    step.read = step_valid && !(cross_branch && (round_q == ROUND_WIDTH'(LAST_ROUND)));
    step.zero_addend = cross_branch && (round_q == ROUND_WIDTH'(LAST_ROUND));
    step.output_round = round_q == ROUND_WIDTH'(LAST_ROUND);
    step.first_branch = slot_branch == '0;
    step.last_branch = 32'(slot_branch) == BRANCHES - 1;
    step.branch = BRANCH_WIDTH'(slot_branch);
    step.order = cross_branch ? 2'(3 - 32'(round_q)) : 2'(4 - 32'(round_q));
    step.entry = entry;
  end

  // the hold point is registered because the peak comes from the Gram unit, and the peak is
  // stable from the accumulation on
  assign margin = HOLD_WIDTH'((MARGIN_WIDTH'(cfg.peak) * MARGIN_WIDTH'(LUT_HOLD_MARGIN_EIGHTHS)) >> 3);

  always_ff @(posedge clk) begin
    hold_q <= HOLD_WIDTH'(cfg.peak) + margin;
  end

  // a run holds every point above the hold point at its value there
  assign grid = SAMPLE_WIDTH'(entry) << GRID_SHIFT;
  assign point_x = (cfg.adapt_busy && (HOLD_WIDTH'(grid) > hold_q)) ? SAMPLE_WIDTH'(hold_q) : grid;

  // the first step of a branch multiplies zero, so its sum is the coefficient itself
  assign select_re = first_step ? '0 : loop_re_q[LOOP_DELAY-1];
  assign select_im = first_step ? '0 : loop_im_q[LOOP_DELAY-1];

  // only the valid and read flags of a step are reset, the rest is read behind them
  always_ff @(posedge clk) begin
    tag_q[0] <= step;
    for (int stage = 1; stage < TAG_STAGES; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
    if (!pipeline_rst_n || flush) begin
      for (int stage = 0; stage < TAG_STAGES; stage++) begin
        tag_q[stage].valid <= 1'b0;
        tag_q[stage].read  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    issue_re_q   <= select_re;
    issue_im_q   <= select_im;
    issue_grid_q <= point_x;
  end

  // The coefficient of a step is read READ_STAGE clocks after the step issues, so the macro
  // answer reaches the sum stage through one register. That register also holds a c_new word
  // for the copy.
  always_ff @(posedge clk) begin
    read_q <= gram_ram.rdata;
  end

  // a x in two pieces on lanes 0 and 1, gain squares on lanes 2 and 3
  assign mac.enable = tag_q[0].valid || (square_kind_q != CHECK_NONE);
  assign mac.op = MAC_MUL;
  assign mac.clear = '1;

  always_comb begin
    mac.a_re = '0;
    mac.a_im = '0;
    mac.b_re = '0;
    mac.b_im = '0;
    mac.c_re = '0;
    mac.c_im = '0;
    mac.a_re[0] = MAC_WIDTH'(issue_re_q[VALUE_WIDTH-1:PIECE_WIDTH]);
    mac.a_im[0] = MAC_WIDTH'(issue_im_q[VALUE_WIDTH-1:PIECE_WIDTH]);
    mac.a_re[1] = MAC_WIDTH'({1'b0, issue_re_q[PIECE_WIDTH-1:0]});
    mac.a_im[1] = MAC_WIDTH'({1'b0, issue_im_q[PIECE_WIDTH-1:0]});
    mac.b_re[0] = MAC_WIDTH'(issue_grid_q);
    mac.b_re[1] = MAC_WIDTH'(issue_grid_q);

    // s conj(s) on lane 2, or the low piece of the bound squared
    mac.a_re[2] = square_re_q;
    mac.a_im[2] = square_im_q;
    mac.b_re[2] = square_re_q;
    mac.b_im[2] = -square_im_q;

    // high piece times low piece and high piece squared, for the bound
    mac.a_re[3] = MAC_WIDTH'(cfg.gain_bound[GAIN_BOUND_WIDTH-1:BOUND_LOW_WIDTH]);
    mac.b_re[3] = MAC_WIDTH'(cfg.gain_bound[BOUND_LOW_WIDTH-1:0]);
    mac.b_im[3] = MAC_WIDTH'(cfg.gain_bound[GAIN_BOUND_WIDTH-1:BOUND_LOW_WIDTH]);
  end

  always_ff @(posedge clk) begin
    product_re_q <= (PRODUCT_WIDTH'(mac.acc_re[0]) <<< PIECE_WIDTH) + PRODUCT_WIDTH'(mac.acc_re[1]);
    product_im_q <= (PRODUCT_WIDTH'(mac.acc_im[0]) <<< PIECE_WIDTH) + PRODUCT_WIDTH'(mac.acc_im[1]);
  end

  // next Horner value, c + ((a x) >> 15)
  always_ff @(posedge clk) begin
    logic [2*VEC_WIDTH-1:0] addend;
    addend = tag_q[PRODUCT_STAGE].zero_addend ? '0 : read_q[2*VEC_WIDTH-1:0];
    next_re_q <= VALUE_WIDTH'(product_re_q >>> HORNER_FRAC) +
        VALUE_WIDTH'(signed'(addend[VEC_WIDTH-1:0]));
    next_im_q <= VALUE_WIDTH'(product_im_q >>> HORNER_FRAC) +
        VALUE_WIDTH'(signed'(addend[2*VEC_WIDTH-1:VEC_WIDTH]));
    loop_re_q[0] <= next_re_q;
    loop_im_q[0] <= next_im_q;
    for (int stage = 1; stage < LOOP_DELAY; stage++) begin
      loop_re_q[stage] <= loop_re_q[stage-1];
      loop_im_q[stage] <= loop_im_q[stage-1];
    end
  end

  // entry, round(a, 12), and its range
  assign entry_re = ENTRY_WIDTH'((next_re_q + VALUE_WIDTH'(1 << (ENTRY_SHIFT - 1))) >>> ENTRY_SHIFT);
  assign entry_im = ENTRY_WIDTH'((next_im_q + VALUE_WIDTH'(1 << (ENTRY_SHIFT - 1))) >>> ENTRY_SHIFT);
  assign entry_overflow = (entry_re != ENTRY_WIDTH'(signed'(entry_re[LUT_WIDTH-1:0]))) ||
      (entry_im != ENTRY_WIDTH'(signed'(entry_im[LUT_WIDTH-1:0])));

  // The branches of a point leave on consecutive clocks, so the gain sum loads every clock
  // and restarts at branch 0 without an enable.
  assign total_re = (tag_q[SUM_STAGE].first_branch ? '0 : gain_re_q) +
      GAIN_SUM_WIDTH'(signed'(entry_re[LUT_WIDTH-1:0]));
  assign total_im = (tag_q[SUM_STAGE].first_branch ? '0 : gain_im_q) +
      GAIN_SUM_WIDTH'(signed'(entry_im[LUT_WIDTH-1:0]));

  always_ff @(posedge clk) begin
    gain_re_q <= total_re;
    gain_im_q <= total_im;
  end

  // gain check on the shared array
  always_ff @(posedge clk) begin
    if (!pipeline_rst_n || flush) begin
      square_kind_q <= CHECK_NONE;
      for (int stage = 0; stage < MAC_LATENCY; stage++) begin
        check_q[stage] <= CHECK_NONE;
      end
    end else begin
      if (state_q == SETUP) begin
        square_kind_q <= CHECK_BOUND;
      end else if (tag_q[SUM_STAGE].valid && tag_q[SUM_STAGE].output_round &&
                   tag_q[SUM_STAGE].last_branch) begin
        square_kind_q <= CHECK_GAIN;
      end else begin
        square_kind_q <= CHECK_NONE;
      end
      check_q[0] <= square_kind_q;
      for (int stage = 1; stage < MAC_LATENCY; stage++) begin
        check_q[stage] <= check_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SETUP) begin
      square_re_q <= MAC_WIDTH'(cfg.gain_bound[BOUND_LOW_WIDTH-1:0]);
      square_im_q <= '0;
    end else begin
      square_re_q <= MAC_WIDTH'(total_re);
      square_im_q <= MAC_WIDTH'(total_im);
    end
  end

  // bound^2 from its pieces, and 16 |s|^2 against it
  assign bound_square = BOUND_SQUARE_WIDTH'(mac.acc_re[2]) +
      (BOUND_SQUARE_WIDTH'(mac.acc_re[3]) << (BOUND_LOW_WIDTH + 1)) +
      (BOUND_SQUARE_WIDTH'(mac.acc_im[3]) << (2 * BOUND_LOW_WIDTH));
  assign gain_square = GAIN_SQUARE_WIDTH'(mac.acc_re[2]) << (2 * BOUND_ALIGN);

  always_ff @(posedge clk) begin
    if (check_q[MAC_LATENCY-1] == CHECK_BOUND) begin
      bound_square_q <= bound_square;
    end
  end

  always_ff @(posedge clk) begin
    if (!pipeline_rst_n || flush) begin
      overflow_q  <= 1'b0;
      gain_fail_q <= 1'b0;
    end else begin
      if (state_q == SETUP) begin
        overflow_q  <= 1'b0;
        gain_fail_q <= 1'b0;
      end
      if (tag_q[SUM_STAGE].valid && tag_q[SUM_STAGE].output_round && entry_overflow) begin
        overflow_q <= 1'b1;
      end
      if ((check_q[MAC_LATENCY-1] == CHECK_GAIN) &&
          (gain_square > GAIN_SQUARE_WIDTH'(bound_square_q))) begin
        gain_fail_q <= 1'b1;
      end
    end
  end

  // shadow bank writes, every entry as built
  always_ff @(posedge clk) begin
    if (!pipeline_rst_n || flush) begin
      lut_write_q <= 1'b0;
    end else begin
      lut_write_q <= tag_q[SUM_STAGE].valid && tag_q[SUM_STAGE].output_round;
    end
    lut_branch_q <= tag_q[SUM_STAGE].branch;
    lut_entry_q  <= tag_q[SUM_STAGE].entry;
    lut_wdata_q  <= {entry_im[LUT_WIDTH-1:0], entry_re[LUT_WIDTH-1:0]};
  end

  // sequence
  always_ff @(posedge clk) begin
    if (!sequence_rst_n) begin
      state_q <= IDLE;
      group_q <= '0;
      round_q <= '0;
      slot_q <= '0;
      drain_q <= '0;
      copy_index_q <= '0;
      copy_step_q <= '0;
      ram_enable_q <= 1'b0;
      ram_write_q <= 1'b0;
      done_q <= 1'b0;
      reject_q <= 1'b0;
      reason_q <= REJECT_NONE;
      abort_ack_q <= 1'b0;
      abort_acked_q <= 1'b0;
      mark_stale_q <= 1'b0;
      build_pass_q <= 1'b0;
      swap_req_q <= 1'b0;
      swapped_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      reject_q <= 1'b0;
      abort_ack_q <= 1'b0;
      mark_stale_q <= 1'b0;
      build_pass_q <= 1'b0;
      swapped_q <= 1'b0;
      ram_enable_q <= 1'b0;
      ram_write_q <= 1'b0;
      if (!phase.abort) begin
        abort_acked_q <= 1'b0;
      end

      if (abort_taken) begin
        // a build that stops before its grant leaves the shadow bank stale
        if (state_q != IDLE) begin
          mark_stale_q <= 1'b1;
        end
        abort_ack_q <= 1'b1;
        abort_acked_q <= 1'b1;
        state_q <= IDLE;
      end else begin
        if (tag_q[READ_STAGE].read) begin
          ram_enable_q <= 1'b1;
          ram_addr_q <= GRAM_ADDR_WIDTH'(NEW_BASE) +
              GRAM_ADDR_WIDTH'({tag_q[READ_STAGE].branch, tag_q[READ_STAGE].order});
        end

        case (state_q)
          IDLE: begin
            if (phase.start) begin
              group_q <= '0;
              round_q <= '0;
              slot_q  <= '0;
              state_q <= SETUP;
            end
          end
          SETUP: state_q <= RUN;
          RUN: begin
            slot_q <= slot_q + 1'b1;
            if (slot_q == SLOT_WIDTH'(SLOTS - 1)) begin
              if (round_q != ROUND_WIDTH'(LAST_ROUND)) begin
                round_q <= round_q + 1'b1;
              end else if (32'(group_q) != GROUPS - 1) begin
                round_q <= '0;
                group_q <= group_q + 1'b1;
              end else begin
                drain_q <= '0;
                state_q <= DRAIN;
              end
            end
          end
          DRAIN: begin
            drain_q <= drain_q + 1'b1;
            if (32'(drain_q) == DRAIN_CYCLES - 1) begin
              state_q <= DECIDE;
            end
          end
          DECIDE: begin
            if (overflow_q || gain_fail_q) begin
              reject_q <= 1'b1;
              reason_q <= overflow_q ? REJECT_LUT_OVERFLOW : REJECT_GAIN_BOUND;
              mark_stale_q <= 1'b1;
              state_q <= IDLE;
            end else begin
              done_q <= 1'b1;
              build_pass_q <= 1'b1;
              reason_q <= REJECT_NONE;
              state_q <= WAIT_GRANT;
            end
          end
          WAIT_GRANT: begin
            if (phase.grant) begin
              swap_req_q <= 1'b1;
              state_q <= SWAP;
            end
          end
          SWAP: begin
            if (lut.swap_ack) begin
              swap_req_q <= 1'b0;
              copy_index_q <= '0;
              copy_step_q <= '0;
              state_q <= COPY;
            end
          end
          COPY: begin
            // read c_new, wait out the read latency, write c_cur from the read register
            copy_step_q <= copy_step_q + 1'b1;
            if (copy_step_q == '0) begin
              ram_enable_q <= 1'b1;
              ram_addr_q   <= GRAM_ADDR_WIDTH'(NEW_BASE) + GRAM_ADDR_WIDTH'(copy_index_q);
            end
            if (32'(copy_step_q) == COPY_STEPS - 1) begin
              ram_enable_q <= 1'b1;
              ram_write_q  <= 1'b1;
              ram_addr_q   <= GRAM_ADDR_WIDTH'(CUR_BASE) + GRAM_ADDR_WIDTH'(copy_index_q);
              copy_index_q <= copy_index_q + 1'b1;
              if (32'(copy_index_q) == COEFS - 1) begin
                state_q <= SWAPPED;
              end
            end
          end
          default: begin
            swapped_q <= 1'b1;
            state_q   <= IDLE;
          end
        endcase
      end
    end
  end

  assign gram_ram.enable = ram_enable_q;
  assign gram_ram.write = ram_write_q;
  assign gram_ram.addr = ram_addr_q;
  assign gram_ram.wdata = read_q;

  assign phase.done = done_q;
  assign phase.reject = reject_q;
  assign phase.reason = reason_q;
  assign phase.abort_ack = abort_ack_q;
  assign phase.swapped = swapped_q;

  assign lut.write = lut_write_q;
  assign lut.branch = 3'(lut_branch_q);
  assign lut.entry = 6'(lut_entry_q);
  assign lut.wdata = lut_wdata_q;
  assign lut.mark_stale = mark_stale_q;
  assign lut.build_pass = build_pass_q;
  assign lut.swap_req = swap_req_q;

  logic unused_phase;
  assign unused_phase = ^{cfg.phase, mac.acc_valid};

endmodule
