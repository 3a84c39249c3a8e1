module hmp_gram
  import hmp_pkg::*;
#(
    parameter int unsigned MEM_DEPTH   = 4,
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,

    hmp_phase_if.phase phase,
    hmp_adapt_cfg_if.gram cfg,
    hmp_ram_port_if.master ref_ram,
    hmp_ram_port_if.master obs_ram,

    hmp_mac_if.array align_mac,
    hmp_mac_if.array solve_mac,
    hmp_mac_if.array lutgen_mac,
    hmp_ram_port_if.slave solve_ram,
    hmp_ram_port_if.slave lutgen_ram,

    hmp_win_if.slave gram_win,
    hmp_win_if.slave coef_win
);

  localparam int unsigned SLOTS = MAC_LANES;
  localparam int unsigned PAIRS = SLOTS / 2;
  localparam int unsigned SHIFT_WIDTH = 6;
  localparam int unsigned PRODUCT_WIDTH = SAMPLE_WIDTH + BASIS_WIDTH;
  localparam int unsigned SHIFT_LIMIT = PRODUCT_WIDTH;
  localparam int unsigned SAMPLE_SELECT_WIDTH = $clog2(MEM_DEPTH + 1);
  localparam int unsigned POWER_SELECT_WIDTH = $clog2(POWERS);
  localparam int unsigned SLOT_SELECT_WIDTH = $clog2(SLOTS);
  localparam int unsigned INDEX_WIDTH = CAP_ADDR_WIDTH + 1;
  localparam int unsigned COEFS = COEF_PER_BRANCH * 2 * MEM_DEPTH;
  localparam int unsigned VECTORS = 3;
  localparam int unsigned VECTOR_STRIDE = 32;
  localparam int unsigned VECTOR_WORDS = VECTORS * VECTOR_STRIDE;
  localparam int unsigned GRAM_USED_WORDS = GRAM_VEC_BASE;
  localparam int unsigned SLICES = GRAM_DATA_WIDTH / 32;
  localparam int unsigned SCALE_CYCLES = 10;
  localparam int unsigned RHO_BITS = BASIS_WIDTH - 1;
  localparam int unsigned PEAK_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned LEADING_LOW = 16;
  localparam int unsigned LEADING_HIGH = 34;
  localparam int unsigned HEADROOM_OFFSET = RHO_BITS - 3;
  localparam int unsigned LEAF_CONTROL = 0;
  localparam int unsigned LEAF_SCHEDULE = 1;
  localparam int unsigned LEAF_ARRAY = 2;
  localparam int unsigned LEAVES = 3;
  localparam int unsigned SELECT_ALIGN = 0;
  localparam int unsigned SELECT_GRAM = 1;
  localparam int unsigned SELECT_SOLVE = 2;
  localparam int unsigned SELECT_LUTGEN = 3;
  localparam int unsigned SELECTS = 4;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_PEAK,
    STATE_SCALE,
    STATE_ACCUM,
    STATE_ZERO,
    STATE_DONE
  } state_e;

  typedef enum logic [2:0] {
    OWNER_NONE,
    OWNER_ALIGN,
    OWNER_GRAM,
    OWNER_SOLVE,
    OWNER_LUTGEN
  } owner_e;

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_READ,
    WINDOW_DATA,
    WINDOW_ACK
  } window_e;

  // reset tree
  logic [LEAVES-1:0] leaf_rst_n;
  logic control_rst_n;
  logic array_rst_n;

  // phase control
  state_e state_q;
  logic [3:0] scale_count_q;
  logic [GRAM_ADDR_WIDTH-1:0] zero_addr_q;
  logic no_rows;
  logic running;
  logic abort_ack_q;
  logic abort_seen_q;
  logic done_q;
  logic flush;

  // stream and basis
  logic stream_start;
  logic stream_busy;
  logic load_scale;
  logic early_arrival;
  logic late_arrival;
  logic peak_valid;
  logic [PAIRS-1:0][SAMPLE_SELECT_WIDTH-1:0] pair_sample_y;
  logic [SLOTS-1:0][SAMPLE_SELECT_WIDTH-1:0] slot_sample_rho;
  logic [SLOTS-1:0][POWER_SELECT_WIDTH-1:0] slot_power;
  logic [SAMPLE_WIDTH-1:0] magnitude;
  logic signed [SLOTS-1:0][PRODUCT_WIDTH-1:0] slot_product;
  logic signed [SLOTS-1:0][BASIS_WIDTH-1:0] basis_re;
  logic signed [SLOTS-1:0][BASIS_WIDTH-1:0] basis_im;
  logic issue;
  logic issue_clear;
  logic [SLOTS-1:0][SLOT_SELECT_WIDTH-1:0] lane_row;
  logic [SLOTS-1:0][SLOT_SELECT_WIDTH-1:0] lane_column;
  logic [SLOTS-1:0] lane_reference;
  logic [MAC_LANES-1:0][POWER_SELECT_WIDTH-1:0] lane_row_power;
  logic [MAC_LANES-1:0][POWER_SELECT_WIDTH-1:0] lane_column_power;
  logic issue_last;
  iq_t reference;
  logic write_start;
  logic [GRAM_ADDR_WIDTH-1:0] write_addr;

  // prescale
  logic [SAMPLE_WIDTH-1:0] peak_q;
  logic [4:0] norm_shift_q;
  logic [POWERS-1:0][SHIFT_WIDTH-1:0] shift_q;
  logic [POWERS-1:0][PRESCALE_WIDTH-1:0] prescale_q;
  logic [POWERS-1:0][HEADROOM_WIDTH-1:0] headroom_q;
  logic [POWERS-1:0][SHIFT_WIDTH-1:0] shift_next;
  logic [POWERS-1:0][PRESCALE_WIDTH-1:0] prescale_next;
  logic [POWERS-1:0][HEADROOM_WIDTH-1:0] headroom_next;

  // word exponents and term shifts
  logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] lane_exponent;
  logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] lane_shift;
  logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] issue_exponent;
  logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] issue_shift;
  logic [MAC_LANES-1:0][EXPONENT_WIDTH-1:0] write_exponent_q;

  // write-out
  logic write_active_q;
  logic [1:0] write_lane_q;
  logic [1:0] write_lane;
  logic write_enable;

  // array
  hmp_mac_if #(
      .OPERAND_WIDTH(ARRAY_WIDTH),
      .ACCUMULATOR_WIDTH(ARRAY_ACC_WIDTH)
  ) array_bus (
      .clk  (clk),
      .rst_n(array_rst_n)
  );
  owner_e owner;
  owner_e owner_q[MAC_LATENCY];
  logic [SELECTS-1:0] owner_select;
  logic [SELECTS-1:0] op_select;
  logic [MAC_LANES-1:0][SELECTS-1:0] lane_select;
  logic [MAC_LANES-1:0][SELECTS-1:0] correlation_select;
  logic signed [MAC_LANES-1:0][ARRAY_WIDTH-1:0] gram_a_re;
  logic signed [MAC_LANES-1:0][ARRAY_WIDTH-1:0] gram_a_im;
  logic signed [MAC_LANES-1:0][ARRAY_WIDTH-1:0] gram_b_re;
  logic signed [MAC_LANES-1:0][ARRAY_WIDTH-1:0] gram_b_im;

  // gram ram
  logic [SLICES-1:0] ram_enable;
  logic ram_write;
  logic [GRAM_ADDR_WIDTH-1:0] ram_addr;
  logic [GRAM_DATA_WIDTH-1:0] ram_wdata;
  logic [GRAM_DATA_WIDTH-1:0] ram_rdata;
  logic [GRAM_DATA_WIDTH-1:0] ram_rdata_q;

  // coefficient vectors after reset
  logic init_q;
  logic [$clog2(VECTOR_WORDS)-1:0] init_index_q;
  logic init_write;
  logic [GRAM_ADDR_WIDTH-1:0] init_word;

  // windows
  window_e window_q;
  logic window_take;
  logic window_coef;
  logic window_error;
  logic window_write;
  logic window_read;
  logic [GRAM_ADDR_WIDTH-1:0] window_word;
  logic [1:0] window_slice;
  logic window_coef_q;
  logic window_error_q;
  logic window_force_q;
  logic [1:0] window_slice_q;
  logic [GRAM_ADDR_WIDTH-1:0] window_word_q;
  logic [31:0] window_rdata;
  logic window_store_q;
  logic [31:0] window_wdata_q;

  if (CAPTURE_LEN > (1 << INDEX_WIDTH)) begin : g_capture_check
    $error("hmp_gram: CAPTURE_LEN exceeds the capture address range");
  end

  hmp_reset_leaves #(
      .LEAVES(LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign control_rst_n = leaf_rst_n[LEAF_CONTROL];
  assign array_rst_n = leaf_rst_n[LEAF_ARRAY];

  assign running = (state_q != STATE_IDLE);

  // phase handshake
  assign flush = running && phase.abort;
  assign no_rows = (cfg.n_last < cfg.n_first) ||
      ((INDEX_WIDTH + 1)'(cfg.n_last) < (INDEX_WIDTH + 1)'(cfg.n_first) + (INDEX_WIDTH + 1)'(MEM_DEPTH));

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      state_q <= STATE_IDLE;
      scale_count_q <= '0;
      zero_addr_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (flush) begin
        state_q <= STATE_IDLE;
      end else begin
        case (state_q)
          STATE_IDLE: begin
            if (phase.start && !phase.abort) begin
              state_q <= STATE_PEAK;
            end
          end
          STATE_PEAK: begin
            if (!stream_busy) begin
              state_q <= STATE_SCALE;
              scale_count_q <= '0;
            end
          end
          STATE_SCALE: begin
            scale_count_q <= scale_count_q + 4'd1;
            if (scale_count_q == 4'(SCALE_CYCLES - 1)) begin
              state_q <= no_rows ? STATE_ZERO : STATE_ACCUM;
              zero_addr_q <= '0;
            end
          end
          STATE_ACCUM: begin
            if (!stream_busy && !write_active_q) begin
              state_q <= STATE_DONE;
            end
          end
          STATE_ZERO: begin
            zero_addr_q <= zero_addr_q + GRAM_ADDR_WIDTH'(1);
            if (zero_addr_q == GRAM_ADDR_WIDTH'(GRAM_USED_WORDS - 1)) begin
              state_q <= STATE_DONE;
            end
          end
          default: begin
            state_q <= STATE_IDLE;
            done_q  <= 1'b1;
          end
        endcase
      end
    end
  end

  // one acknowledge per abort, also when idle
  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      abort_ack_q  <= 1'b0;
      abort_seen_q <= 1'b0;
    end else begin
      abort_ack_q  <= phase.abort && !abort_seen_q && !abort_ack_q;
      abort_seen_q <= phase.abort && (abort_seen_q || abort_ack_q);
    end
  end

  assign phase.done = done_q;
  assign phase.reject = 1'b0;
  assign phase.reason = REJECT_NONE;
  assign phase.abort_ack = abort_ack_q;
  assign phase.swapped = 1'b0;

  logic unused_phase;
  assign unused_phase = phase.grant;

  // stream, basis and schedule
  assign stream_start = ((state_q == STATE_IDLE) && phase.start && !phase.abort) ||
      ((state_q == STATE_SCALE) && (scale_count_q == 4'(SCALE_CYCLES - 1)) && !no_rows);
  assign load_scale = (state_q == STATE_SCALE) && (scale_count_q == '0);

  hmp_gram_sched #(
      .MEM_DEPTH(MEM_DEPTH),
      .SLOTS(SLOTS)
  ) u_sched (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_SCHEDULE]),
      .start(stream_start && !flush),
      .accumulate(state_q == STATE_SCALE),
      .flush(flush),
      .load_scale(load_scale),
      .n_first(cfg.n_first),
      .n_last(cfg.n_last),
      .busy(stream_busy),
      .ref_ram(ref_ram),
      .obs_ram(obs_ram),
      .early_arrival(early_arrival),
      .late_arrival(late_arrival),
      .peak_valid(peak_valid),
      .pair_sample_y(pair_sample_y),
      .slot_sample_rho(slot_sample_rho),
      .slot_power(slot_power),
      .issue(issue),
      .issue_clear(issue_clear),
      .lane_row(lane_row),
      .lane_column(lane_column),
      .lane_reference(lane_reference),
      .lane_row_power(lane_row_power),
      .lane_column_power(lane_column_power),
      .issue_last(issue_last),
      .reference(reference),
      .write_start(write_start),
      .write_addr(write_addr)
  );

  hmp_gram_basis #(
      .MEM_DEPTH(MEM_DEPTH),
      .SLOTS(SLOTS),
      .SHIFT_WIDTH(SHIFT_WIDTH)
  ) u_basis (
      .clk(clk),
      .rst_n(array_rst_n),
      .early_arrival(early_arrival),
      .late_arrival(late_arrival),
      .ram_word(obs_ram.rdata),
      .norm_shift(norm_shift_q),
      .power_shift(shift_q),
      .inject(state_q == STATE_SCALE),
      .inject_peak(peak_q),
      .pair_sample_y(pair_sample_y),
      .slot_sample_rho(slot_sample_rho),
      .slot_power(slot_power),
      .magnitude(magnitude),
      .slot_product(slot_product),
      .basis_re(basis_re),
      .basis_im(basis_im)
  );

  // peak magnitude of the aligned range, then the prescales
  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      peak_q <= '0;
      norm_shift_q <= '0;
      shift_q <= '0;
      prescale_q <= '0;
      headroom_q <= '0;
    end else begin
      if ((state_q == STATE_IDLE) && phase.start) begin
        peak_q <= '0;
      end else if ((state_q == STATE_PEAK) && peak_valid && (magnitude > peak_q)) begin
        peak_q <= magnitude;
      end
      if ((state_q == STATE_PEAK) && !stream_busy) begin
        norm_shift_q <= 5'(RHO_BITS - peak_length((PEAK_WIDTH)'(peak_q | SAMPLE_WIDTH'(1))));
      end
      if ((state_q == STATE_SCALE) && (scale_count_q == 4'(SCALE_CYCLES - 1))) begin
        shift_q <= shift_next;
        prescale_q <= prescale_next;
        headroom_q <= headroom_next;
      end
    end
  end

  // E_k = clamp(19 + c_k - B_k, 0, 15), t_k = c_k - E_k and h_k = clamp(3 + c_k - B_k, 0, 4)
  always_comb begin
    int length;
    int offset;
    int exponent;
    int shift;
    int headroom;
    length = peak_length((PEAK_WIDTH)'(peak_q | SAMPLE_WIDTH'(1)));
    for (int power = 0; power < POWERS; power++) begin
      int bits;
      if (power == 0) begin
        offset = 18;
        bits   = peak_length((PEAK_WIDTH)'(peak_q) + (PEAK_WIDTH)'(1)) + int'(RHO_BITS) - 1;
      end else begin
        offset = 19 + power * (15 - length);
        bits   = product_length(slot_product[power-1]);
      end
      exponent = int'(RHO_BITS) + offset - bits;
      headroom = exponent - int'(HEADROOM_OFFSET);
      if (headroom < 0) begin
        headroom = 0;
      end
      if (headroom > int'(GRAM_ROUND_SHIFT)) begin
        headroom = int'(GRAM_ROUND_SHIFT);
      end
      if (exponent < 0) begin
        exponent = 0;
      end
      if (exponent > 15) begin
        exponent = 15;
      end
      shift = offset - exponent;
      if (shift > int'(SHIFT_LIMIT)) begin
        shift = int'(SHIFT_LIMIT);
      end
      prescale_next[power] = PRESCALE_WIDTH'(exponent);
      shift_next[power] = SHIFT_WIDTH'(shift);
      headroom_next[power] = HEADROOM_WIDTH'(headroom);
    end
  end

  function automatic int peak_length(logic [PEAK_WIDTH-1:0] value);
    int length;
    length = 0;
    for (int position = 0; position < PEAK_WIDTH; position++) begin
      if (value[position]) begin
        length = position + 1;
      end
    end
    return length;
  endfunction

  // In the last prescale cycle the product (R + 1) rho_k is zero or lies in [2^16, 2^35),
  // because rho_k is at least 2^(19 - k) for a peak above zero, so its leading one is searched
  // in bits 16 to 34 only.
  function automatic int product_length(logic [PRODUCT_WIDTH-1:0] value);
    int length;
    length = 0;
    for (int position = LEADING_LOW; position <= LEADING_HIGH; position++) begin
      if (value[position]) begin
        length = position + 1;
      end
    end
    return length;
  endfunction

  assign cfg.prescale = prescale_q;
  assign cfg.peak = peak_q;
  assign cfg.vec_init = init_q;

  // The accumulators start at half an LSB of the word, so bits e and up are the word rounded
  // half up. Only the five exponents that occur are decoded.
  function automatic logic [ACC_WIDTH-1:0] word_bits(logic signed [ARRAY_ACC_WIDTH-1:0] accumulator,
                                                     logic [EXPONENT_WIDTH-1:0] exponent);
    logic signed [ARRAY_ACC_WIDTH-1:0] shifted;
    logic [ACC_WIDTH-1:0] word;
    word = '0;
    for (int shift = 0; shift <= GRAM_ROUND_SHIFT; shift++) begin
      shifted = accumulator >>> shift;
      word = word | ({ACC_WIDTH{exponent == EXPONENT_WIDTH'(shift)}} & ACC_WIDTH'(shifted));
    end
    return word;
  endfunction

  // accumulators are written out over four cycles after the last row of a pass
  always_ff @(posedge clk) begin
    if (!control_rst_n || flush) begin
      write_active_q <= 1'b0;
      write_lane_q   <= '0;
    end else if (write_start) begin
      write_active_q <= 1'b1;
      write_lane_q   <= 2'd1;
    end else if (write_active_q) begin
      write_lane_q   <= write_lane_q + 2'd1;
      write_active_q <= (write_lane_q != 2'(MAC_LANES - 1));
    end
  end

  assign write_enable = write_start || write_active_q;
  assign write_lane   = write_start ? 2'd0 : write_lane_q;

  // shared array, owned by the unit whose phase runs
  always_comb begin
    case (cfg.phase)
      PHASE_ALIGN: owner = OWNER_ALIGN;
      PHASE_ACCUM: owner = OWNER_GRAM;
      PHASE_SOLVE: owner = OWNER_SOLVE;
      PHASE_BUILD, PHASE_SWAP: owner = OWNER_LUTGEN;
      default: owner = OWNER_NONE;
    endcase
  end

  // The operands are selected by a registered one-hot copy of the owner in every lane and
  // one for the operation, so the select is a cycle behind the phase. No client issues in the
  // first cycle of its phase, which the bound checkers assert. The enable follows the phase
  // itself, so an issue outside the owner's phase is still dropped.
  always_comb begin
    owner_select = '0;
    owner_select[SELECT_ALIGN] = owner == OWNER_ALIGN;
    owner_select[SELECT_GRAM] = owner == OWNER_GRAM;
    owner_select[SELECT_SOLVE] = owner == OWNER_SOLVE;
    owner_select[SELECT_LUTGEN] = owner == OWNER_LUTGEN;
    if (!array_rst_n) begin
      owner_select = '0;
    end
  end

  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_select
    hmp_keep_reg #(
        .WIDTH(SELECTS)
    ) u_select (
        .clk(clk),
        .d  (owner_select),
        .q  (lane_select[lane])
    );
  end

  hmp_keep_reg #(
      .WIDTH(SELECTS)
  ) u_op_select (
      .clk(clk),
      .d  (owner_select),
      .q  (op_select)
  );

  always_comb begin
    case (owner)
      OWNER_ALIGN: array_bus.enable = align_mac.enable;
      OWNER_GRAM: array_bus.enable = issue;
      OWNER_SOLVE: array_bus.enable = solve_mac.enable;
      OWNER_LUTGEN: array_bus.enable = lutgen_mac.enable;
      default: array_bus.enable = 1'b0;
    endcase
  end

  assign array_bus.op = mac_op_e'(({2{op_select[SELECT_ALIGN]}} & align_mac.op) |
      ({2{op_select[SELECT_GRAM]}} & MAC_MUL_CONJ) | ({2{op_select[SELECT_SOLVE]}} & solve_mac.op) |
      ({2{op_select[SELECT_LUTGEN]}} & lutgen_mac.op));

  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      array_bus.clear[lane] = (lane_select[lane][SELECT_ALIGN] && align_mac.clear[lane]) ||
          (lane_select[lane][SELECT_GRAM] && issue_clear) ||
          (lane_select[lane][SELECT_SOLVE] && solve_mac.clear[lane]) ||
          (lane_select[lane][SELECT_LUTGEN] && lutgen_mac.clear[lane]);
    end
  end

  // column (or reference) times the conjugate of the row
  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      if (lane_reference[lane]) begin
        gram_a_re[lane] = ARRAY_WIDTH'(reference.i);
        gram_a_im[lane] = ARRAY_WIDTH'(reference.q);
      end else begin
        gram_a_re[lane] = basis_re[lane_column[lane]];
        gram_a_im[lane] = basis_im[lane_column[lane]];
      end
      gram_b_re[lane] = basis_re[lane_row[lane]];
      gram_b_im[lane] = basis_im[lane_row[lane]];
    end
  end

  assign array_bus.a_re = pick(
      lane_select, align_mac.a_re, gram_a_re, solve_mac.a_re, lutgen_mac.a_re
  );
  assign array_bus.a_im = pick(
      lane_select, align_mac.a_im, gram_a_im, solve_mac.a_im, lutgen_mac.a_im
  );
  assign array_bus.b_re = pick(
      lane_select, align_mac.b_re, gram_b_re, solve_mac.b_re, lutgen_mac.b_re
  );
  assign array_bus.b_im = pick(
      lane_select, align_mac.b_im, gram_b_im, solve_mac.b_im, lutgen_mac.b_im
  );

  // The c operands of a client enter only with its own correlation, the one operation that
  // reads them, so a client that never correlates leaves the array's c operands at zero.
  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      correlation_select[lane] = '0;
      correlation_select[lane][SELECT_ALIGN] = lane_select[lane][SELECT_ALIGN] &&
          (align_mac.op == MAC_CORR);
      correlation_select[lane][SELECT_SOLVE] = lane_select[lane][SELECT_SOLVE] &&
          (solve_mac.op == MAC_CORR);
      correlation_select[lane][SELECT_LUTGEN] = lane_select[lane][SELECT_LUTGEN] &&
          (lutgen_mac.op == MAC_CORR);
    end
  end

  assign array_bus.c_re = pick(
      correlation_select, align_mac.c_re, '0, solve_mac.c_re, lutgen_mac.c_re
  );
  assign array_bus.c_im = pick(
      correlation_select, align_mac.c_im, '0, solve_mac.c_im, lutgen_mac.c_im
  );

  // one operand of every lane, as an and-or of the clients under the lane's select
  function automatic logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] pick(
      logic [MAC_LANES-1:0][SELECTS-1:0] select, logic [MAC_LANES-1:0][MAC_WIDTH-1:0] from_align,
      logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] from_gram,
      logic [MAC_LANES-1:0][MAC_WIDTH-1:0] from_solve,
      logic [MAC_LANES-1:0][MAC_WIDTH-1:0] from_lutgen);
    logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] align_wide;
    logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] solve_wide;
    logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] lutgen_wide;
    logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] picked;
    align_wide  = widen(from_align);
    solve_wide  = widen(from_solve);
    lutgen_wide = widen(from_lutgen);
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      picked[lane] = ({ARRAY_WIDTH{select[lane][SELECT_ALIGN]}} & align_wide[lane]) |
          ({ARRAY_WIDTH{select[lane][SELECT_GRAM]}} & from_gram[lane]) |
          ({ARRAY_WIDTH{select[lane][SELECT_SOLVE]}} & solve_wide[lane]) |
          ({ARRAY_WIDTH{select[lane][SELECT_LUTGEN]}} & lutgen_wide[lane]);
    end
    return picked;
  endfunction

  // client operands are sign-extended into the array
  function automatic logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] widen(
      logic [MAC_LANES-1:0][MAC_WIDTH-1:0] operand);
    logic [MAC_LANES-1:0][ARRAY_WIDTH-1:0] wide;
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      wide[lane] = ARRAY_WIDTH'($signed(operand[lane]));
    end
    return wide;
  endfunction

  // Word exponent e = min(4, h_kp + h_kq) of a Gram lane, whose products are rounded by 4 - e,
  // and CROSS_ROUND_SHIFT of a cross-vector lane, whose products are exact. Only the unit's own
  // issues round, so the other clients see plain sums.
  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      logic [HEADROOM_WIDTH:0] total;
      total = {1'b0, headroom_q[lane_row_power[lane]]} + {1'b0, headroom_q[lane_column_power[lane]]};
      if (lane_reference[lane]) begin
        lane_exponent[lane] = EXPONENT_WIDTH'(CROSS_ROUND_SHIFT);
        lane_shift[lane] = '0;
      end else if (total >= (HEADROOM_WIDTH + 1)'(GRAM_ROUND_SHIFT)) begin
        lane_exponent[lane] = EXPONENT_WIDTH'(GRAM_ROUND_SHIFT);
        lane_shift[lane] = '0;
      end else begin
        lane_exponent[lane] = EXPONENT_WIDTH'(total);
        lane_shift[lane] = EXPONENT_WIDTH'(GRAM_ROUND_SHIFT) - EXPONENT_WIDTH'(total);
      end
      issue_exponent[lane] = issue ? lane_exponent[lane] : '0;
      issue_shift[lane] = issue ? lane_shift[lane] : '0;
    end
  end

  hmp_adapt_mac u_mac (
      .clk(clk),
      .rst_n(array_rst_n),
      .word_exponent(issue_exponent),
      .term_shift(issue_shift),
      .mac(array_bus)
  );

  // The exponents of a pass are kept from its last row, because the lanes can take the next
  // pass before its words are written out.
  always_ff @(posedge clk) begin
    if (issue_last) begin
      write_exponent_q <= lane_exponent;
    end
  end

  // results go to every client, the valid only to the one that issued
  always_ff @(posedge clk) begin
    if (!array_rst_n) begin
      for (int stage = 0; stage < MAC_LATENCY; stage++) begin
        owner_q[stage] <= OWNER_NONE;
      end
    end else begin
      owner_q[0] <= owner;
      for (int stage = 1; stage < MAC_LATENCY; stage++) begin
        owner_q[stage] <= owner_q[stage-1];
      end
    end
  end

  assign align_mac.acc_valid = array_bus.acc_valid && (owner_q[MAC_LATENCY-1] == OWNER_ALIGN);
  assign align_mac.acc_re = array_bus.acc_re;
  assign align_mac.acc_im = array_bus.acc_im;
  assign solve_mac.acc_valid = array_bus.acc_valid && (owner_q[MAC_LATENCY-1] == OWNER_SOLVE);
  assign solve_mac.acc_re = array_bus.acc_re;
  assign solve_mac.acc_im = array_bus.acc_im;
  assign lutgen_mac.acc_valid = array_bus.acc_valid && (owner_q[MAC_LATENCY-1] == OWNER_LUTGEN);
  assign lutgen_mac.acc_re = array_bus.acc_re;
  assign lutgen_mac.acc_im = array_bus.acc_im;

  // coefficient vectors, identity c_cur and c_new, zero c_ls
  assign init_write = init_q && (cfg.phase == PHASE_IDLE) && !window_take && (window_q == WINDOW_IDLE);
  assign init_word = GRAM_ADDR_WIDTH'(GRAM_VEC_BASE) + GRAM_ADDR_WIDTH'(init_index_q);

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      init_q <= 1'b1;
      init_index_q <= '0;
    end else if (init_write) begin
      init_index_q <= init_index_q + 1'b1;
      init_q <= (32'(init_index_q) != VECTOR_WORDS - 1);
    end
  end

  function automatic logic [GRAM_DATA_WIDTH-1:0] vector_reset(logic [GRAM_ADDR_WIDTH-1:0] word);
    logic [GRAM_DATA_WIDTH-1:0] value;
    value = '0;
    if ((32'(word) == GRAM_VEC_BASE + VECTOR_STRIDE * VEC_CUR) ||
        (32'(word) == GRAM_VEC_BASE + VECTOR_STRIDE * VEC_NEW)) begin
      value[VEC_WIDTH-1:0] = VEC_WIDTH'(1) << VEC_FRAC;
    end
    return value;
  endfunction

  // gram and coefficient windows, served in IDLE only
  always_comb begin
    logic [1:0] vector;
    logic [4:0] index;
    vector = coef_win.addr[7:6];
    index = coef_win.addr[5:1];
    window_coef = 1'b0;
    window_error = 1'b0;
    window_write = 1'b0;
    window_read = 1'b0;
    window_word = '0;
    window_slice = '0;
    if (gram_win.req) begin
      window_read = !gram_win.write;
      window_slice = gram_win.addr[GRAM_ADDR_WIDTH+:2];
      window_word = gram_win.addr[GRAM_ADDR_WIDTH-1:0];
      window_error = gram_win.write || (window_slice == 2'd3) ||
          (gram_win.addr[WIN_ADDR_WIDTH-1:GRAM_ADDR_WIDTH+2] != '0);
    end else if (coef_win.req) begin
      window_coef = 1'b1;
      window_write = coef_win.write;
      window_read = !coef_win.write;
      window_slice = {1'b0, coef_win.addr[0]};
      window_word = GRAM_ADDR_WIDTH'(GRAM_VEC_BASE) + GRAM_ADDR_WIDTH'({vector, index});
      window_error = (vector == 2'd3) || (32'(index) >= COEFS) ||
          (coef_win.addr[WIN_ADDR_WIDTH-1:8] != '0) ||
          (coef_win.write && ((vector != 2'(VEC_NEW)) || init_q));
    end
    window_error = window_error || (cfg.phase != PHASE_IDLE);
  end

  assign window_take = (window_q == WINDOW_IDLE) && control_rst_n && (gram_win.req || coef_win.req);

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      window_q <= WINDOW_IDLE;
      window_coef_q <= 1'b0;
      window_error_q <= 1'b0;
      window_force_q <= 1'b0;
      window_store_q <= 1'b0;
    end else begin
      window_store_q <= window_take && window_write && !window_error;
      case (window_q)
        WINDOW_IDLE: begin
          if (window_take) begin
            window_coef_q <= window_coef;
            window_error_q <= window_error;
            window_slice_q <= window_slice;
            window_word_q <= window_word;
            window_force_q <= init_q &&
                (window_word >= GRAM_ADDR_WIDTH'(GRAM_VEC_BASE) + GRAM_ADDR_WIDTH'(init_index_q)) &&
                (window_word < GRAM_ADDR_WIDTH'(GRAM_VEC_BASE + VECTOR_WORDS));
            window_q <= (window_error || window_write) ? WINDOW_ACK : WINDOW_READ;
          end
        end
        WINDOW_READ: window_q <= WINDOW_DATA;
        default: window_q <= WINDOW_IDLE;
      endcase
    end
  end

  // An accepted write is made in the cycle after the take from registered address, slice and
  // data, when the window already holds the ram, so the ram inputs of that write do not wait
  // for the decode of the request.
  always_ff @(posedge clk) begin
    window_wdata_q <= coef_win.wdata;
  end

  // a vector word read before its reset write returns the reset value
  always_comb begin
    logic [GRAM_DATA_WIDTH-1:0] word;
    word = window_force_q ? vector_reset(window_word_q) : ram_rdata_q;
    window_rdata = word[32*window_slice_q+:32];
  end

  assign gram_win.ack   = ((window_q == WINDOW_DATA) || (window_q == WINDOW_ACK)) && !window_coef_q;
  assign gram_win.err   = window_error_q;
  assign gram_win.rdata = (window_q == WINDOW_DATA) ? window_rdata : '0;
  assign coef_win.ack   = ((window_q == WINDOW_DATA) || (window_q == WINDOW_ACK)) && window_coef_q;
  assign coef_win.err   = window_error_q;
  assign coef_win.rdata = (window_q == WINDOW_DATA) ? window_rdata : '0;

  logic unused_window;
  assign unused_window = ^{gram_win.wdata};

  // gram ram port, by phase
  always_comb begin
    ram_enable = '0;
    ram_write  = 1'b0;
    ram_addr   = '0;
    ram_wdata  = '0;
    case (cfg.phase)
      PHASE_ACCUM: begin
        if (state_q == STATE_ZERO) begin
          ram_enable = '1;
          ram_write  = 1'b1;
          ram_addr   = zero_addr_q;
        end else if (write_enable) begin
          ram_enable = '1;
          ram_write = 1'b1;
          ram_addr = write_addr;
          ram_wdata = {
            word_bits(array_bus.acc_im[write_lane], write_exponent_q[write_lane]),
            word_bits(array_bus.acc_re[write_lane], write_exponent_q[write_lane])
          };
        end
      end
      PHASE_SOLVE: begin
        ram_enable = {SLICES{solve_ram.enable}};
        ram_write  = solve_ram.write;
        ram_addr   = solve_ram.addr;
        ram_wdata  = solve_ram.wdata;
      end
      PHASE_BUILD, PHASE_SWAP: begin
        ram_enable = {SLICES{lutgen_ram.enable}};
        ram_write  = lutgen_ram.write;
        ram_addr   = lutgen_ram.addr;
        ram_wdata  = lutgen_ram.wdata;
      end
      PHASE_IDLE: begin
        // A window read enables the ram whether it is refused or not, because a read has no
        // side effect and its data is not shown when refused.
        if (window_store_q) begin
          ram_enable[window_slice_q] = 1'b1;
          ram_write = 1'b1;
        end else if (window_take && window_read) begin
          ram_enable = '1;
        end else if (init_write) begin
          ram_enable = '1;
          ram_write  = 1'b1;
        end
        ram_addr  = window_store_q ? window_word_q : window_take ? window_word : init_word;
        ram_wdata = window_store_q ? {SLICES{window_wdata_q}} : vector_reset(init_word);
      end
      default: begin
      end
    endcase
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    hmp_ram_1p #(
        .WORDS(GRAM_WORDS),
        .WIDTH(32)
    ) u_ram (
        .clk(clk),
        .enable(ram_enable[slice]),
        .write(ram_write),
        .addr(ram_addr),
        .wdata(ram_wdata[32*slice+:32]),
        .wmask('1),
        .rdata(ram_rdata[32*slice+:32])
    );
  end

  // macro output registered before any logic
  always_ff @(posedge clk) begin
    ram_rdata_q <= ram_rdata;
  end

  assign solve_ram.rdata  = ram_rdata_q;
  assign lutgen_ram.rdata = ram_rdata_q;

endmodule
