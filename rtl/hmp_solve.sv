module hmp_solve #(
    parameter int unsigned MEM_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    hmp_phase_if.phase phase,
    hmp_adapt_cfg_if.solver cfg,
    hmp_ram_port_if.master gram_ram,
    hmp_mac_if.client mac
);

  import hmp_pkg::*;
  import hmp_solve_pkg::*;

  localparam int unsigned N = COEF_PER_BRANCH * 2 * MEM_DEPTH;
  localparam int unsigned INDEX_WIDTH = 6;
  localparam int unsigned SLOT_WIDTH = $clog2(N);
  localparam int unsigned ADDR_WIDTH = GRAM_ADDR_WIDTH;
  localparam int unsigned WIDE_LENGTH_WIDTH = 7;
  localparam int unsigned OUTSTANDING_WIDTH = 4;
  localparam int unsigned COEF_BASE = GRAM_VEC_BASE;
  localparam int unsigned NEW_BASE = GRAM_VEC_BASE + VEC_NEW * 32;
  localparam int unsigned LS_BASE = GRAM_VEC_BASE + VEC_LS * 32;
  localparam int signed PIVOT_POINT = 2 * MANT_FRAC;
  // the read request is registered, so the data follows the request by one more cycle
  localparam int unsigned SCAN_STAGES = RAM_READ_LATENCY + 1;

  typedef enum logic [4:0] {
    IDLE,
    SCAN_DIAG,
    SCAN_CROSS,
    SCALE,
    SCALE_CROSS,
    COLUMN,
    PIVOT,
    CHECK,
    NORMALIZE,
    NORMALIZE_WAIT,
    RECIPROCAL,
    DIAG_WRITE,
    ROW,
    EXPONENT,
    FORWARD,
    PSI,
    BACK,
    SOLUTION,
    OUTPUT,
    UPDATE,
    DRAIN,
    DONE,
    REJECT
  } state_e;

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [ADDR_WIDTH-1:0] addr_t;

  if ((MEM_DEPTH < 2) || (MEM_DEPTH > MAX_MEM_DEPTH)) begin : g_depth_check
    $error("hmp_solve: MEM_DEPTH must be 2 to %0d", MAX_MEM_DEPTH);
  end

  // word of Gram entry (p, q), p <= q
  function automatic addr_t word_addr(index_t p, index_t q);
    return addr_t'(p) * addr_t'(N) - ((addr_t'(p) * (addr_t'(p) - addr_t'(1))) >> 1) + addr_t'(q) -
        addr_t'(p);
  endfunction

  // power of r in basis i
  function automatic logic [2:0] power_of(index_t i);
    return (32'(i >> 2) < MEM_DEPTH) ? {1'b0, i[1:0]} : 3'(i[1:0]) + 3'd1;
  endfunction

  function automatic logic [WIDE_LENGTH_WIDTH-1:0] wide_length(logic signed [WIDE_WIDTH-1:0] value);
    logic [WIDE_LENGTH_WIDTH-1:0] length;
    length = 1;
    for (int bit_index = 0; bit_index < WIDE_WIDTH - 1; bit_index++) begin
      if (value[bit_index] != value[WIDE_WIDTH-1]) begin
        length = WIDE_LENGTH_WIDTH'(bit_index + 2);
      end
    end
    return length;
  endfunction

  state_e state_q;
  state_e next_q;
  logic flush;
  logic abort_taken;
  logic abort_acked_q;

  // settings held for the run
  logic [4:0] lambda_q;
  logic [2:0] pivot_log2_q;
  logic [15:0] mu_q;
  logic [POWERS-1:0][PRESCALE_WIDTH-1:0] prescale_q;

  // loop counters
  index_t row_q;
  index_t group_q;
  index_t inner_q;
  logic final_q;
  logic slot_b_q;
  logic first_q;

  // exponents
  logic [EXP_WIDTH-1:0] basis_exp_q[N];
  logic exp_ready_q;
  logic [$clog2(SCAN_STAGES+1)-1:0] exp_wait_q;
  logic signed [SHIFT_WIDTH-1:0] cross_exp_q;
  logic [LENGTH_WIDTH-1:0] cross_length_q;
  logic [LENGTH_WIDTH-1:0] zeta_length_q;
  logic [LENGTH_WIDTH-1:0] psi_length_q;
  logic [LENGTH_WIDTH-1:0] solution_length_q;

  // scans
  logic [SCAN_STAGES-1:0] scan_valid_q;
  logic [SCAN_STAGES-1:0] scan_cross_q;
  index_t scan_index_q[SCAN_STAGES];

  // products
  logic issuing;
  logic emit;
  index_t inner_count;
  product_t product;
  addr_t a_addr;
  addr_t b_addr;
  logic a_capture;
  logic b_read;
  logic group_end;
  logic pass_end;
  logic [OUTSTANDING_WIDTH-1:0] outstanding_q;
  logic drained;

  // ram port
  logic ram_enable_q;
  logic ram_write_q;
  addr_t ram_addr_q;
  logic [GRAM_DATA_WIDTH-1:0] ram_wdata_q;
  logic write_now;
  logic a_slot_q;
  logic a_capture_q;
  product_t b_slot_q;

  // pivot
  logic signed [WIDE_WIDTH-1:0] pivot_q;
  logic [MANT_WIDTH-1:0] reference;
  logic pivot_valid;
  logic signed [WIDE_WIDTH-1:0] pivot_value;
  logic [EXP_WIDTH-1:0] pivot_exp;
  logic pivot_bad;
  logic [EXP_WIDTH-1:0] current_exp_q;
  logic [MANT_WIDTH-1:0] scaled_pivot_q;
  logic recip_start_q;
  logic recip_done;
  logic [MANT_WIDTH-1:0] recip_result;

  // path results
  logic result_valid;
  post_t result_post;
  logic [GRAM_DATA_WIDTH-1:0] result_wdata;
  logic [LENGTH_WIDTH-1:0] result_length;
  logic result_unfit;
  logic norm_valid;

  // Coefficients are formed twice, first into staging words to check their range and then
  // into c_ls and c_new, so that a COEF_RANGE reject leaves every vector as it was.
  logic commit_q;
  logic range_fail_q;
  addr_t ls_base;
  addr_t new_base;
  state_e resume;

  // handshake outputs
  logic done_q;
  logic reject_q;
  logic abort_ack_q;

  assign abort_taken = phase.abort && !abort_acked_q;
  assign ls_base = commit_q ? addr_t'(LS_BASE) : addr_t'(STAGE_LS_BASE);
  assign new_base = commit_q ? addr_t'(NEW_BASE) : addr_t'(STAGE_NEW_BASE);
  assign flush = abort_taken || (state_q == REJECT);

  // product of the current slot
  always_comb begin
    index_t column;
    logic [SHIFT_WIDTH-1:0] output_shift;
    inner_count = '0;
    product = '0;
    product.valid = 1'b1;
    product.first = first_q;
    product.last = final_q;
    product.op = MAC_MUL;
    product.a_field = A_COMPLEX;
    product.b_source = B_ONE;
    product.post.dest = DEST_RAM;
    a_addr = '0;
    b_addr = '0;
    a_capture = 1'b0;
    column = row_q + 1'b1 + inner_q;
    output_shift = SHIFT_WIDTH'(38) - cross_exp_q + SHIFT_WIDTH'(basis_exp_q[SLOT_WIDTH'(group_q)])
        - SHIFT_WIDTH'(prescale_q[power_of(group_q)]);
    case (state_q)
      SCALE: begin
        a_addr = word_addr(row_q, group_q);
        product.auto_window = 1'b1;
        product.b_source = (row_q == group_q) ? B_LOADED : B_ONE;
        product.post.shift = SHIFT_WIDTH'(basis_exp_q[SLOT_WIDTH'(row_q)]) + SHIFT_WIDTH'(basis_exp_q[SLOT_WIDTH'(group_q)]);
        product.post.width = WIDTH_MATRIX;
        product.post.addr = a_addr;
      end
      SCALE_CROSS: begin
        a_addr = addr_t'(CROSS_BASE) + addr_t'(group_q);
        product.auto_window = 1'b1;
        product.post.shift = SHIFT_WIDTH'(basis_exp_q[SLOT_WIDTH'(group_q)]) + cross_exp_q;
        product.post.width = WIDTH_VECTOR;
        product.post.addr = a_addr;
        product.post.track = TRACK_CROSS;
      end
      COLUMN: begin
        a_addr = word_addr(group_q, group_q);
        b_addr = word_addr(group_q, row_q);
        product.op = MAC_MUL_CONJ;
        product.a_field = A_REAL_Q;
        product.b_source = B_COMPLEX;
        product.negate = 1'b1;
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC);
        product.post.width = WIDTH_MATRIX;
        product.post.addr = addr_t'(COLUMN_BASE) + addr_t'(group_q);
      end
      PIVOT: begin
        inner_count = row_q;
        if (final_q) begin
          a_addr = word_addr(row_q, row_q);
          a_capture = 1'b1;
          product.a_field = A_REAL_I;
        end else begin
          a_addr = addr_t'(COLUMN_BASE) + addr_t'(inner_q);
          b_addr = word_addr(inner_q, row_q);
          product.b_source = B_COMPLEX;
        end
        product.post.dest = DEST_PIVOT;
      end
      ROW: begin
        inner_count = row_q;
        if (final_q) begin
          a_addr = word_addr(row_q, group_q);
        end else begin
          a_addr = addr_t'(COLUMN_BASE) + addr_t'(inner_q);
          b_addr = word_addr(inner_q, group_q);
          product.b_source = B_COMPLEX;
        end
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC) - SHIFT_WIDTH'(current_exp_q);
        product.post.width = WIDTH_MATRIX;
        product.post.addr  = word_addr(row_q, group_q);
      end
      FORWARD: begin
        inner_count = row_q;
        product.op = MAC_MUL_CONJ;
        product.window = window_of((psi_length_q > cross_length_q) ? psi_length_q : cross_length_q);
        if (final_q) begin
          a_addr = addr_t'(CROSS_BASE) + addr_t'(row_q);
        end else begin
          a_addr = addr_t'(PSI_BASE) + addr_t'(inner_q);
          b_addr = word_addr(inner_q, row_q);
          product.b_source = B_COMPLEX;
          product.negate = 1'b1;
        end
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC) - SHIFT_WIDTH'(current_exp_q);
        product.post.width = WIDTH_VECTOR;
        product.post.addr  = addr_t'(CROSS_BASE) + addr_t'(row_q);
        product.post.track = TRACK_ZETA;
      end
      PSI: begin
        a_addr = addr_t'(CROSS_BASE) + addr_t'(row_q);
        b_addr = word_addr(row_q, row_q);
        product.auto_window = 1'b1;
        product.b_source = B_REAL_Q;
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC);
        product.post.width = WIDTH_VECTOR;
        product.post.addr = addr_t'(PSI_BASE) + addr_t'(row_q);
        product.post.track = TRACK_PSI;
      end
      BACK: begin
        inner_count = index_t'(N - 1) - row_q;
        product.window =
            window_of((solution_length_q > zeta_length_q) ? solution_length_q : zeta_length_q);
        if (final_q) begin
          a_addr = addr_t'(CROSS_BASE) + addr_t'(row_q);
        end else begin
          a_addr = addr_t'(SOLUTION_BASE) + addr_t'(column);
          b_addr = word_addr(row_q, column);
          product.b_source = B_COMPLEX;
          product.negate = 1'b1;
        end
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC);
        product.post.width = WIDTH_VECTOR;
        product.post.addr  = addr_t'(TEMP_WORD);
      end
      SOLUTION: begin
        a_addr = addr_t'(TEMP_WORD);
        b_addr = word_addr(row_q, row_q);
        product.auto_window = 1'b1;
        product.b_source = B_REAL_Q;
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC) - SHIFT_WIDTH'(current_exp_q);
        product.post.width = WIDTH_VECTOR;
        product.post.addr = addr_t'(SOLUTION_BASE) + addr_t'(row_q);
        product.post.track = TRACK_SOLUTION;
      end
      OUTPUT: begin
        a_addr = addr_t'(SOLUTION_BASE) + addr_t'(group_q);
        product.auto_window = 1'b1;
        product.post.shift = output_shift;
        product.post.width = WIDTH_COEF;
        product.post.addr = ls_base + addr_t'(group_q);
      end
      UPDATE: begin
        inner_count = index_t'(2);
        product.a_field = A_COEF;
        if (final_q) begin
          a_addr = addr_t'(COEF_BASE) + addr_t'(group_q);
          product.b_source = B_UNIT15;
        end else begin
          a_addr = (inner_q == '0) ? ls_base + addr_t'(group_q) :
                                     addr_t'(COEF_BASE) + addr_t'(group_q);
          product.b_source = B_MU;
          product.negate = inner_q != '0;
        end
        product.post.shift = SHIFT_WIDTH'(MU_FRAC);
        product.post.width = WIDTH_COEF;
        product.post.floor = 1'b1;
        product.post.addr  = new_base + addr_t'(group_q);
      end
      default: ;
    endcase
    b_read = (product.b_source == B_COMPLEX) || (product.b_source == B_REAL_Q);
  end

  assign issuing = (state_q == SCALE) || (state_q == SCALE_CROSS) || (state_q == COLUMN) ||
      (state_q == PIVOT) || (state_q == ROW) || (state_q == FORWARD) || (state_q == PSI) ||
      (state_q == BACK) || (state_q == SOLUTION) || (state_q == OUTPUT) || (state_q == UPDATE);
  assign write_now = result_valid && (result_post.dest == DEST_RAM);
  assign emit = issuing && !write_now && !abort_taken;
  assign group_end = emit && slot_b_q && final_q;

  // last group of the pass
  always_comb begin
    pass_end = 1'b0;
    case (state_q)
      SCALE: pass_end = (row_q == index_t'(N - 1)) && (group_q == index_t'(N - 1));
      SCALE_CROSS, OUTPUT, UPDATE: pass_end = group_q == index_t'(N - 1);
      COLUMN: pass_end = group_q == row_q - 1'b1;
      ROW: pass_end = group_q == index_t'(N - 1);
      default: pass_end = 1'b1;
    endcase
  end

  assign drained = (outstanding_q == '0) && !result_valid && !(|scan_valid_q) && !ram_write_q;

  // ram port and slot tags
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ram_enable_q <= 1'b0;
      ram_write_q <= 1'b0;
      a_slot_q <= 1'b0;
      a_capture_q <= 1'b0;
      b_slot_q <= '0;
    end else begin
      ram_enable_q <= 1'b0;
      ram_write_q <= 1'b0;
      a_slot_q <= 1'b0;
      a_capture_q <= 1'b0;
      b_slot_q <= '0;
      if (write_now) begin
        ram_enable_q <= 1'b1;
        ram_write_q  <= 1'b1;
        ram_addr_q   <= result_post.addr;
        ram_wdata_q  <= result_wdata;
      end else if ((state_q == CHECK) && !pivot_bad) begin
        ram_enable_q <= 1'b1;
        ram_write_q  <= 1'b1;
        ram_addr_q   <= addr_t'(ROW_EXP_BASE) + addr_t'(row_q);
        ram_wdata_q  <= GRAM_DATA_WIDTH'(pivot_exp);
      end else if ((state_q == EXPONENT) && (exp_wait_q == '0)) begin
        ram_enable_q <= 1'b1;
        ram_addr_q   <= addr_t'(ROW_EXP_BASE) + addr_t'(row_q);
      end else if (state_q == DIAG_WRITE) begin
        ram_enable_q <= 1'b1;
        ram_write_q <= 1'b1;
        ram_addr_q <= word_addr(row_q, row_q);
        ram_wdata_q <= {FIELD_WIDTH'(signed'(recip_result)), FIELD_WIDTH'(signed'(scaled_pivot_q))};
      end else if ((state_q == SCAN_DIAG) || (state_q == SCAN_CROSS)) begin
        ram_enable_q <= 1'b1;
        ram_addr_q <= (state_q == SCAN_DIAG) ? word_addr(
            group_q, group_q
        ) : addr_t'(CROSS_BASE) + addr_t'(group_q);
      end else if (emit && !slot_b_q) begin
        ram_enable_q <= 1'b1;
        ram_addr_q <= a_addr;
        a_slot_q <= 1'b1;
        a_capture_q <= a_capture;
      end else if (emit) begin
        ram_enable_q <= b_read;
        ram_addr_q <= b_addr;
        b_slot_q <= product;
      end
    end
  end

  assign gram_ram.enable = ram_enable_q;
  assign gram_ram.write  = ram_write_q;
  assign gram_ram.addr   = ram_addr_q;
  assign gram_ram.wdata  = ram_wdata_q;

  // groups in flight
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_WIDTH'(group_end) -
          OUTSTANDING_WIDTH'(write_now || pivot_valid);
    end
  end

  // scan results
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_valid_q <= '0;
      scan_cross_q <= '0;
    end else begin
      scan_valid_q <= {
        scan_valid_q[SCAN_STAGES-2:0], (state_q == SCAN_DIAG) || (state_q == SCAN_CROSS)
      };
      scan_cross_q <= {scan_cross_q[SCAN_STAGES-2:0], state_q == SCAN_CROSS};
    end
    scan_index_q[0] <= group_q;
    for (int stage = 1; stage < SCAN_STAGES; stage++) begin
      scan_index_q[stage] <= scan_index_q[stage-1];
    end
  end

  // Basis exponent t = ceil((L + 1) / 2) from the leading one L of the diagonal, and the
  // cross exponent that brings every scaled cross entry below one.
  always_ff @(posedge clk) begin
    logic [LENGTH_WIDTH-1:0] re_length;
    logic [LENGTH_WIDTH-1:0] im_length;
    logic signed [SHIFT_WIDTH-1:0] candidate;
    logic [SLOT_WIDTH-1:0] index;
    re_length = length_of(gram_ram.rdata[0+:FIELD_WIDTH]);
    im_length = length_of(gram_ram.rdata[FIELD_WIDTH+:FIELD_WIDTH]);
    index = SLOT_WIDTH'(scan_index_q[SCAN_STAGES-1]);
    candidate = SHIFT_WIDTH'((re_length > im_length) ? re_length : im_length) - 8'sd1 -
        SHIFT_WIDTH'(basis_exp_q[index]);
    if ((state_q == IDLE) && phase.start) begin
      cross_exp_q <= -SHIFT_WIDTH'(FIELD_WIDTH);
    end
    if (scan_valid_q[SCAN_STAGES-1]) begin
      if (!scan_cross_q[SCAN_STAGES-1]) begin
        basis_exp_q[index] <= EXP_WIDTH'(re_length >> 1);
      end else if (candidate > cross_exp_q) begin
        cross_exp_q <= candidate;
      end
    end
  end

  // largest lengths written per vector, for the block windows
  always_ff @(posedge clk) begin
    if (!rst_n || (state_q == IDLE)) begin
      cross_length_q <= 1;
      zeta_length_q <= 1;
      psi_length_q <= 1;
      solution_length_q <= 1;
    end else if (write_now) begin
      case (result_post.track)
        TRACK_CROSS: if (result_length > cross_length_q) cross_length_q <= result_length;
        TRACK_ZETA: if (result_length > zeta_length_q) zeta_length_q <= result_length;
        TRACK_PSI: if (result_length > psi_length_q) psi_length_q <= result_length;
        TRACK_SOLUTION: if (result_length > solution_length_q) solution_length_q <= result_length;
        default: ;
      endcase
    end
  end

  // Pivot test and row exponent. The pivot has 60 fractional bits, so a leading one at
  // bit P gives e = ceil((61 - P) / 2) and a scaled pivot d 2^(2e) in [1, 4).
  always_comb begin
    logic [WIDE_LENGTH_WIDTH-1:0] length;
    logic signed [SHIFT_WIDTH-1:0] threshold_exp;
    logic signed [WIDE_WIDTH-1:0] threshold;
    length = wide_length(pivot_q);
    pivot_exp = (length >= WIDE_LENGTH_WIDTH'(PIVOT_POINT + 3)) ? '0 :
        EXP_WIDTH'((WIDE_LENGTH_WIDTH'(PIVOT_POINT + 3) - length) >> 1);
    threshold_exp = SHIFT_WIDTH'(MANT_FRAC) + SHIFT_WIDTH'(pivot_log2_q) - SHIFT_WIDTH'(lambda_q);
    threshold = (threshold_exp >= 0) ?
        WIDE_WIDTH'(signed'(reference)) <<< threshold_exp : WIDE_WIDTH'(signed'(reference)) >>> 1;
    pivot_bad = (pivot_q <= 0) || (pivot_q < threshold);
  end

  assign norm_valid = state_q == NORMALIZE;

  // after the staged update, reject or form the vectors again in place
  always_comb begin
    resume = next_q;
    if ((next_q == DONE) && !commit_q) begin
      resume = range_fail_q ? REJECT : OUTPUT;
    end
  end

  // The row exponents wait in spare Gram words from the pivot test to the substitutions, and
  // each forward and solution pass reads its own back into current_exp_q first.
  always_ff @(posedge clk) begin
    if (!rst_n || abort_taken || (state_q == IDLE)) begin
      exp_ready_q <= 1'b0;
      exp_wait_q  <= '0;
    end else if (state_q == EXPONENT) begin
      exp_wait_q  <= exp_wait_q + 1'b1;
      exp_ready_q <= 32'(exp_wait_q) == SCAN_STAGES;
    end else begin
      exp_wait_q <= '0;
      if ((state_q == DRAIN) && drained) begin
        exp_ready_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      range_fail_q <= 1'b0;
    end else begin
      if ((state_q == IDLE) && phase.start) begin
        commit_q <= 1'b0;
        range_fail_q <= 1'b0;
      end
      if ((state_q == DRAIN) && drained && (resume == OUTPUT) && (next_q == DONE)) begin
        commit_q <= 1'b1;
      end
      if (write_now && result_unfit) begin
        range_fail_q <= 1'b1;
      end
    end
  end

  // sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      next_q <= IDLE;
      row_q <= '0;
      group_q <= '0;
      inner_q <= '0;
      final_q <= 1'b0;
      slot_b_q <= 1'b0;
      first_q <= 1'b0;
      recip_start_q <= 1'b0;
      done_q <= 1'b0;
      reject_q <= 1'b0;
      abort_ack_q <= 1'b0;
      abort_acked_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      reject_q <= 1'b0;
      abort_ack_q <= 1'b0;
      recip_start_q <= 1'b0;
      if (!phase.abort) begin
        abort_acked_q <= 1'b0;
      end
      if (pivot_valid) begin
        pivot_q <= pivot_value;
      end

      if (abort_taken) begin
        state_q <= IDLE;
        slot_b_q <= 1'b0;
        abort_ack_q <= 1'b1;
        abort_acked_q <= 1'b1;
      end else begin
        case (state_q)
          IDLE: begin
            if (phase.start) begin
              lambda_q <= cfg.lambda;
              pivot_log2_q <= cfg.pivot_log2;
              mu_q <= cfg.mu;
              prescale_q <= cfg.prescale;
              row_q <= '0;
              group_q <= '0;
              slot_b_q <= 1'b0;
              state_q <= SCAN_DIAG;
            end
          end
          SCAN_DIAG, SCAN_CROSS: begin
            group_q <= group_q + 1'b1;
            if (group_q == index_t'(N - 1)) begin
              state_q <= DRAIN;
              next_q  <= (state_q == SCAN_DIAG) ? SCAN_CROSS : SCALE;
            end
          end
          DRAIN: begin
            if (drained && ((resume == FORWARD) || (resume == SOLUTION)) && !exp_ready_q) begin
              state_q <= EXPONENT;
            end else if (drained) begin
              state_q  <= resume;
              inner_q  <= '0;
              first_q  <= 1'b1;
              slot_b_q <= 1'b0;
              final_q  <= 1'b1;
              case (resume)
                SCAN_CROSS, SCALE_CROSS, COLUMN, OUTPUT, UPDATE: group_q <= '0;
                SCALE: begin
                  row_q   <= '0;
                  group_q <= '0;
                end
                ROW: group_q <= row_q + 1'b1;
                default: ;
              endcase
              case (resume)
                PIVOT, ROW, FORWARD: final_q <= row_q == '0;
                BACK: final_q <= row_q == index_t'(N - 1);
                UPDATE: final_q <= 1'b0;
                default: ;
              endcase
            end
          end
          CHECK: begin
            if (pivot_bad) begin
              state_q <= REJECT;
            end else begin
              current_exp_q <= pivot_exp;
              state_q <= NORMALIZE;
            end
          end
          EXPONENT: begin
            if (32'(exp_wait_q) == SCAN_STAGES) begin
              current_exp_q <= EXP_WIDTH'(gram_ram.rdata);
              state_q <= DRAIN;
            end
          end
          NORMALIZE: state_q <= NORMALIZE_WAIT;
          NORMALIZE_WAIT: begin
            if (result_valid) begin
              scaled_pivot_q <= result_wdata[MANT_WIDTH-1:0];
              recip_start_q <= 1'b1;
              state_q <= RECIPROCAL;
            end
          end
          RECIPROCAL: begin
            if (recip_done) begin
              state_q <= DIAG_WRITE;
            end
          end
          DIAG_WRITE: begin
            state_q <= DRAIN;
            if (row_q == index_t'(N - 1)) begin
              next_q <= FORWARD;
              row_q  <= '0;
            end else begin
              next_q <= ROW;
            end
          end
          DONE: begin
            done_q  <= 1'b1;
            state_q <= IDLE;
          end
          REJECT: begin
            reject_q <= 1'b1;
            state_q  <= IDLE;
          end
          default: begin
            // issuing passes: slot a, slot b, then the next product
            if (emit) begin
              slot_b_q <= !slot_b_q;
              if (slot_b_q) begin
                first_q <= final_q;
                if (!final_q) begin
                  inner_q <= inner_q + 1'b1;
                  final_q <= inner_q + 1'b1 == inner_count;
                end else if (pass_end) begin
                  state_q <= DRAIN;
                  case (state_q)
                    SCALE: next_q <= SCALE_CROSS;
                    SCALE_CROSS: begin
                      next_q <= PIVOT;
                      row_q  <= '0;
                    end
                    COLUMN: next_q <= PIVOT;
                    PIVOT: next_q <= CHECK;
                    ROW: begin
                      next_q <= COLUMN;
                      row_q  <= row_q + 1'b1;
                    end
                    FORWARD: next_q <= PSI;
                    PSI: begin
                      if (row_q == index_t'(N - 1)) begin
                        next_q <= BACK;
                      end else begin
                        next_q <= FORWARD;
                        row_q  <= row_q + 1'b1;
                      end
                    end
                    BACK: next_q <= SOLUTION;
                    SOLUTION: begin
                      if (row_q == '0) begin
                        next_q <= OUTPUT;
                      end else begin
                        next_q <= BACK;
                        row_q  <= row_q - 1'b1;
                      end
                    end
                    OUTPUT: next_q <= UPDATE;
                    default: next_q <= DONE;
                  endcase
                end else begin
                  inner_q <= '0;
                  group_q <= group_q + 1'b1;
                  case (state_q)
                    SCALE: begin
                      if (group_q == index_t'(N - 1)) begin
                        row_q   <= row_q + 1'b1;
                        group_q <= row_q + 1'b1;
                      end
                    end
                    ROW: final_q <= row_q == '0;
                    UPDATE: final_q <= 1'b0;
                    default: ;
                  endcase
                end
              end
            end
          end
        endcase
      end
    end
  end

  hmp_solve_path u_path (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .lambda(lambda_q),
      .mu(mu_q),
      .a_slot(a_slot_q),
      .a_capture(a_capture_q),
      .b_slot(b_slot_q),
      .rdata(gram_ram.rdata),
      .mac(mac),
      .norm_valid(norm_valid),
      .norm_value(pivot_q),
      .norm_shift(SHIFT_WIDTH'(MANT_FRAC) - SHIFT_WIDTH'({current_exp_q, 1'b0})),
      .reference(reference),
      .pivot_valid(pivot_valid),
      .pivot_value(pivot_value),
      .result_valid(result_valid),
      .result_post(result_post),
      .result_wdata(result_wdata),
      .result_length(result_length),
      .result_unfit(result_unfit)
  );

  hmp_recip u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(recip_start_q),
      .value(scaled_pivot_q),
      .done(recip_done),
      .result(recip_result)
  );

  assign phase.done = done_q;
  assign phase.reject = reject_q;
  assign phase.reason = !reject_q ? REJECT_NONE : range_fail_q ? REJECT_COEF_RANGE : REJECT_PIVOT;
  assign phase.abort_ack = abort_ack_q;
  assign phase.swapped = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{phase.grant, result_post.shift, result_post.width, result_post.floor,
                           cfg.phase, mac.acc_valid};

endmodule
