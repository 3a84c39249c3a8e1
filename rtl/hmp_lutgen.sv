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
  localparam int unsigned POINTS = 8;
  localparam int unsigned POINT_WIDTH = $clog2(POINTS);
  localparam int unsigned BATCHES = LUT_ENTRIES / POINTS;
  localparam int unsigned BATCH_WIDTH = INDEX_WIDTH - POINT_WIDTH;
  localparam int unsigned BRANCH_WIDTH = $clog2(BRANCHES);
  localparam int unsigned HORNER_FRAC = 15;
  localparam int unsigned ENTRY_SHIFT = VEC_FRAC - LUT_FRAC;
  localparam int unsigned VALUE_WIDTH = VEC_WIDTH + 2;
  localparam int unsigned PRODUCT_WIDTH = VALUE_WIDTH + SAMPLE_WIDTH + 1;
  localparam int unsigned ENTRY_WIDTH = VALUE_WIDTH - ENTRY_SHIFT;
  localparam int unsigned GAIN_SUM_WIDTH = LUT_WIDTH + BRANCH_WIDTH;
  localparam int unsigned BOUND_ALIGN = GAIN_FRAC - LUT_FRAC;
  localparam int unsigned SQUARE_IN_WIDTH = (GAIN_SUM_WIDTH + BOUND_ALIGN > GAIN_BOUND_WIDTH) ?
      GAIN_SUM_WIDTH + BOUND_ALIGN : GAIN_BOUND_WIDTH + 1;
  localparam int unsigned SQUARE_WIDTH = 2 * SQUARE_IN_WIDTH;
  localparam int unsigned PIECE_WIDTH = 16;
  localparam int unsigned HOLD_WIDTH = SAMPLE_WIDTH + 2;
  localparam int unsigned MARGIN_WIDTH = SAMPLE_WIDTH + 4;
  // the Horner loop is POINTS clocks: issue, array, product, sum and the loop delay
  localparam int unsigned PRODUCT_STAGE = MAC_LATENCY + 1;
  localparam int unsigned SUM_STAGE = MAC_LATENCY + 2;
  localparam int unsigned TAG_STAGES = SUM_STAGE + 1;
  localparam int unsigned LOOP_DELAY = POINTS - SUM_STAGE - 1;
  localparam int unsigned COPY_STEPS = 4;
  localparam int unsigned DRAIN_CYCLES = 12;
  localparam int unsigned NEW_BASE = GRAM_VEC_BASE + VEC_NEW * 32;
  localparam int unsigned CUR_BASE = GRAM_VEC_BASE + VEC_CUR * 32;

  typedef enum logic [3:0] {
    IDLE,
    SETUP,
    PREFETCH,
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
    logic parity;
    logic output_round;
    logic first_branch;
    logic last_branch;
    logic [BRANCH_WIDTH-1:0] branch;
    logic [INDEX_WIDTH-1:0] entry;
  } step_t;

  if ((LUT_ENTRIES < 16) || (LUT_ENTRIES > 64) || ((1 << INDEX_WIDTH) != LUT_ENTRIES))
  begin : g_entries_check
    $error("hmp_lutgen: LUT_ENTRIES must be a power of two from 16 to 64");
  end

  function automatic logic [1:0] last_round(logic [BRANCH_WIDTH-1:0] branch);
    return (32'(branch) < MEM_DEPTH) ? 2'd2 : 2'd3;
  endfunction

  state_e state_q;
  logic abort_taken;
  logic abort_acked_q;
  logic flush;

  // round position
  logic [BATCH_WIDTH-1:0] batch_q;
  logic [BRANCH_WIDTH-1:0] branch_q;
  logic [1:0] round_q;
  logic [POINT_WIDTH-1:0] point_q;
  logic [BATCH_WIDTH-1:0] next_batch;
  logic [BRANCH_WIDTH-1:0] next_branch;
  logic [1:0] next_round;
  logic next_exists;

  // coefficients of the current and next round, packed as in the Gram RAM
  logic [2*VEC_WIDTH-1:0] operand_q;
  logic [2*VEC_WIDTH-1:0] addend_q;
  logic [2*VEC_WIDTH-1:0] addend_prev_q;
  logic [2*VEC_WIDTH-1:0] next_operand_q;
  logic [2*VEC_WIDTH-1:0] next_addend_q;
  logic parity_q;
  logic zero_addend;
  logic round_load;
  logic operand_clk;
  logic addend_clk;
  logic round_clk;

  // prefetch reads
  // the read request is registered, so the data follows the fetch by one more cycle
  localparam int unsigned FETCH_STAGES = RAM_READ_LATENCY + 1;
  logic [1:0] fetch_q[FETCH_STAGES];
  logic [1:0] fetch_q_next;
  logic [GRAM_ADDR_WIDTH-1:0] fetch_addr;
  logic ram_enable_q;
  logic ram_write_q;
  logic [GRAM_ADDR_WIDTH-1:0] ram_addr_q;
  logic [GRAM_DATA_WIDTH-1:0] ram_wdata_q;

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
  logic signed [GAIN_SUM_WIDTH-1:0] gain_re[POINTS];
  logic signed [GAIN_SUM_WIDTH-1:0] gain_im[POINTS];
  logic signed [GAIN_SUM_WIDTH-1:0] gain_next_re;
  logic signed [GAIN_SUM_WIDTH-1:0] gain_next_im;
  logic gain_write;
  logic signed [GAIN_SUM_WIDTH-1:0] total_re;
  logic signed [GAIN_SUM_WIDTH-1:0] total_im;
  logic square_valid_q;
  logic signed [SQUARE_IN_WIDTH-1:0] square_re_in_q;
  logic signed [SQUARE_IN_WIDTH-1:0] square_im_in_q;
  logic [SQUARE_WIDTH-1:0] square_re_q;
  logic [SQUARE_WIDTH-1:0] square_im_q;
  logic compare_valid_q;
  logic [SQUARE_WIDTH:0] bound_square_q;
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

  // an abort after the grant lets the swap and the copy finish
  assign abort_taken = phase.abort && !abort_acked_q && (state_q != SWAP) && (state_q != COPY)
      && (state_q != SWAPPED);
  assign flush = abort_taken;

  // round after the current one
  always_comb begin
    next_batch  = batch_q;
    next_branch = branch_q;
    next_round  = round_q + 2'd1;
    next_exists = 1'b1;
    if (round_q == last_round(branch_q)) begin
      next_round = '0;
      if (32'(branch_q) == BRANCHES - 1) begin
        next_branch = '0;
        next_batch  = batch_q + 1'b1;
        next_exists = 32'(batch_q) != BATCHES - 1;
      end else begin
        next_branch = branch_q + 1'b1;
      end
    end
  end

  // Two reads at most per round of eight points, c3 and c2 ahead of round 0 and one
  // addend otherwise, made in the first two points of the round before.
  always_comb begin
    logic [1:0] coef_index;
    logic [BRANCH_WIDTH-1:0] fetch_branch;
    logic [1:0] fetch_round;
    logic [1:0] fetch_kind;
    logic fetch;
    fetch_branch = (state_q == PREFETCH) ? branch_q : next_branch;
    fetch_round = (state_q == PREFETCH) ? round_q : next_round;
    fetch = 1'b0;
    fetch_kind = 2'd0;
    coef_index = 2'd3;
    if ((state_q == PREFETCH) || ((state_q == RUN) && next_exists)) begin
      if (point_q == '0) begin
        fetch = fetch_round != 2'd3;
        fetch_kind = (fetch_round == '0) ? 2'd1 : 2'd2;
        coef_index = (fetch_round == '0) ? 2'd3 : 2'd2 - fetch_round;
      end else if ((point_q == POINT_WIDTH'(1)) && (fetch_round == '0)) begin
        fetch = 1'b1;
        fetch_kind = 2'd2;
        coef_index = 2'd2;
      end
    end
    fetch_q_next = fetch ? fetch_kind : 2'd0;
    fetch_addr   = GRAM_ADDR_WIDTH'(NEW_BASE) + GRAM_ADDR_WIDTH'({fetch_branch, coef_index});
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int stage = 0; stage < FETCH_STAGES; stage++) begin
        fetch_q[stage] <= '0;
      end
    end else begin
      fetch_q[0] <= ((state_q == PREFETCH) || (state_q == RUN)) ? fetch_q_next : 2'd0;
      for (int stage = 1; stage < FETCH_STAGES; stage++) begin
        fetch_q[stage] <= fetch_q[stage-1];
      end
    end
  end

  // The coefficient registers load once or twice per round of eight clocks, so they run on
  // gated clocks instead of an enable multiplexer per flop. The last round of a cross-term
  // branch adds zero.
  assign zero_addend = ((state_q == PREFETCH) || (state_q == RUN)) && (point_q == '0) &&
      ((state_q == PREFETCH ? round_q : next_round) == 2'd3);
  assign round_load = (point_q == POINT_WIDTH'(POINTS - 1)) &&
      ((state_q == PREFETCH) || ((state_q == RUN) && next_exists));

  hmp_clock_gate u_operand_gate (
      .clk(clk),
      .enable(fetch_q[FETCH_STAGES-1] == 2'd1),
      .gated_clk(operand_clk)
  );

  hmp_clock_gate u_addend_gate (
      .clk(clk),
      .enable((fetch_q[FETCH_STAGES-1] == 2'd2) || zero_addend),
      .gated_clk(addend_clk)
  );

  hmp_clock_gate u_round_gate (
      .clk(clk),
      .enable(round_load),
      .gated_clk(round_clk)
  );

  always_ff @(posedge operand_clk) begin
    next_operand_q <= gram_ram.rdata[2*VEC_WIDTH-1:0];
  end

  always_ff @(posedge addend_clk) begin
    next_addend_q <= zero_addend ? '0 : gram_ram.rdata[2*VEC_WIDTH-1:0];
  end

  // the previous addend matters only once a round is in flight, so PREFETCH may load it too
  always_ff @(posedge round_clk) begin
    operand_q <= next_operand_q;
    addend_q <= next_addend_q;
    addend_prev_q <= addend_q;
  end

  // operand select, c3 in round 0 and the loop value after it
  always_comb begin
    if (round_q == '0) begin
      select_re = VALUE_WIDTH'(signed'(operand_q[VEC_WIDTH-1:0]));
      select_im = VALUE_WIDTH'(signed'(operand_q[2*VEC_WIDTH-1:VEC_WIDTH]));
    end else begin
      select_re = loop_re_q[LOOP_DELAY-1];
      select_im = loop_im_q[LOOP_DELAY-1];
    end
  end

  // The hold point is registered because the peak comes from the Gram unit. The peak is stable
  // from the accumulation on, so the register has settled well before the first point issues.
  assign margin = HOLD_WIDTH'((MARGIN_WIDTH'(cfg.peak) * MARGIN_WIDTH'(LUT_HOLD_MARGIN_EIGHTHS)) >> 3);

  always_ff @(posedge clk) begin
    hold_q <= HOLD_WIDTH'(cfg.peak) + margin;
  end

  // a run holds every point above the hold point at its value there
  assign grid = SAMPLE_WIDTH'({batch_q, point_q}) << GRID_SHIFT;
  assign point_x = (cfg.adapt_busy && (HOLD_WIDTH'(grid) > hold_q)) ? SAMPLE_WIDTH'(hold_q) : grid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int stage = 0; stage < TAG_STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0].valid <= state_q == RUN;
      tag_q[0].parity <= parity_q;
      tag_q[0].output_round <= round_q == last_round(branch_q);
      tag_q[0].first_branch <= branch_q == '0;
      tag_q[0].last_branch <= 32'(branch_q) == BRANCHES - 1;
      tag_q[0].branch <= branch_q;
      tag_q[0].entry <= {batch_q, point_q};
      for (int stage = 1; stage < TAG_STAGES; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    issue_re_q   <= select_re;
    issue_im_q   <= select_im;
    issue_grid_q <= point_x;
  end

  // a x from the high piece on lane 0 and the unsigned low piece on lane 1
  assign mac.enable = tag_q[0].valid;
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
  end

  always_ff @(posedge clk) begin
    product_re_q <= (PRODUCT_WIDTH'(mac.acc_re[0]) <<< PIECE_WIDTH) + PRODUCT_WIDTH'(mac.acc_re[1]);
    product_im_q <= (PRODUCT_WIDTH'(mac.acc_im[0]) <<< PIECE_WIDTH) + PRODUCT_WIDTH'(mac.acc_im[1]);
  end

  // next Horner value, c + ((a x) >> 15), with the addend of the step's own round
  always_ff @(posedge clk) begin
    logic [2*VEC_WIDTH-1:0] addend;
    addend = (tag_q[PRODUCT_STAGE].parity == parity_q) ? addend_q : addend_prev_q;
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

  // static gain per grid point, summed over the branches of a batch
  assign total_re = gain_re[tag_q[SUM_STAGE].entry[POINT_WIDTH-1:0]] +
      GAIN_SUM_WIDTH'(signed'(entry_re[LUT_WIDTH-1:0]));
  assign total_im = gain_im[tag_q[SUM_STAGE].entry[POINT_WIDTH-1:0]] +
      GAIN_SUM_WIDTH'(signed'(entry_im[LUT_WIDTH-1:0]));
  assign gain_write = tag_q[SUM_STAGE].valid && tag_q[SUM_STAGE].output_round;
  assign gain_next_re = tag_q[SUM_STAGE].first_branch ?
      GAIN_SUM_WIDTH'(signed'(entry_re[LUT_WIDTH-1:0])) : total_re;
  assign gain_next_im = tag_q[SUM_STAGE].first_branch ?
      GAIN_SUM_WIDTH'(signed'(entry_im[LUT_WIDTH-1:0])) : total_im;

  // A point's sum changes once per branch of its batch, so each runs on its own gated clock
  // instead of an enable multiplexer per flop.
  for (genvar point = 0; point < POINTS; point++) begin : g_gain
    logic gain_clk;
    logic signed [GAIN_SUM_WIDTH-1:0] sum_re_q;
    logic signed [GAIN_SUM_WIDTH-1:0] sum_im_q;

    hmp_clock_gate u_gain_gate (
        .clk(clk),
        .enable(gain_write && (tag_q[SUM_STAGE].entry[POINT_WIDTH-1:0] == POINT_WIDTH'(point))),
        .gated_clk(gain_clk)
    );

    always_ff @(posedge gain_clk) begin
      sum_re_q <= gain_next_re;
      sum_im_q <= gain_next_im;
    end

    assign gain_re[point] = sum_re_q;
    assign gain_im[point] = sum_im_q;
  end

  always_ff @(posedge clk) begin
    // the sum has 12 fractional bits and the bound 14, so the sum is scaled by 4 ahead of the square
    square_re_in_q <= (state_q == SETUP) ? SQUARE_IN_WIDTH'(cfg.gain_bound) :
        SQUARE_IN_WIDTH'(total_re) <<< BOUND_ALIGN;
    square_im_in_q <= (state_q == SETUP) ? '0 : SQUARE_IN_WIDTH'(total_im) <<< BOUND_ALIGN;
    square_re_q <= SQUARE_WIDTH'(square_re_in_q * square_re_in_q);
    square_im_q <= SQUARE_WIDTH'(square_im_in_q * square_im_in_q);
    if (state_q == PREFETCH && point_q == POINT_WIDTH'(1)) begin
      bound_square_q <= (SQUARE_WIDTH + 1)'(square_re_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      square_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
      overflow_q <= 1'b0;
      gain_fail_q <= 1'b0;
    end else begin
      square_valid_q  <= tag_q[SUM_STAGE].valid && tag_q[SUM_STAGE].output_round && tag_q[SUM_STAGE].last_branch;
      compare_valid_q <= square_valid_q;
      if (state_q == SETUP) begin
        overflow_q  <= 1'b0;
        gain_fail_q <= 1'b0;
      end
      if (tag_q[SUM_STAGE].valid && tag_q[SUM_STAGE].output_round && entry_overflow) begin
        overflow_q <= 1'b1;
      end
      if (compare_valid_q &&
          ((SQUARE_WIDTH + 1)'(square_re_q) + (SQUARE_WIDTH + 1)'(square_im_q) > bound_square_q)) begin
        gain_fail_q <= 1'b1;
      end
    end
  end

  // shadow bank writes, every entry as built
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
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
    if (!rst_n) begin
      state_q <= IDLE;
      batch_q <= '0;
      branch_q <= '0;
      round_q <= '0;
      point_q <= '0;
      parity_q <= 1'b0;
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
        if (fetch_q_next != 2'd0 && ((state_q == PREFETCH) || (state_q == RUN))) begin
          ram_enable_q <= 1'b1;
          ram_addr_q   <= fetch_addr;
        end

        case (state_q)
          IDLE: begin
            if (phase.start) begin
              batch_q  <= '0;
              branch_q <= '0;
              round_q  <= '0;
              point_q  <= '0;
              state_q  <= SETUP;
            end
          end
          SETUP: state_q <= PREFETCH;
          PREFETCH: begin
            point_q <= point_q + 1'b1;
            if (point_q == POINT_WIDTH'(POINTS - 1)) begin
              parity_q <= !parity_q;
              state_q  <= RUN;
            end
          end
          RUN: begin
            point_q <= point_q + 1'b1;
            if (point_q == POINT_WIDTH'(POINTS - 1)) begin
              if (next_exists) begin
                batch_q  <= next_batch;
                branch_q <= next_branch;
                round_q  <= next_round;
                parity_q <= !parity_q;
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
            // read c_new, wait out the read latency, write c_cur
            copy_step_q <= copy_step_q + 1'b1;
            if (copy_step_q == '0) begin
              ram_enable_q <= 1'b1;
              ram_addr_q   <= GRAM_ADDR_WIDTH'(NEW_BASE) + GRAM_ADDR_WIDTH'(copy_index_q);
            end
            if (32'(copy_step_q) == COPY_STEPS - 1) begin
              ram_enable_q <= 1'b1;
              ram_write_q  <= 1'b1;
              ram_addr_q   <= GRAM_ADDR_WIDTH'(CUR_BASE) + GRAM_ADDR_WIDTH'(copy_index_q);
              ram_wdata_q  <= gram_ram.rdata;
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
  assign gram_ram.wdata = ram_wdata_q;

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
