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
  localparam int unsigned OUTSTANDING_WIDTH = 4;
  // the read request is registered, so the data follows the request by one more cycle
  localparam int unsigned SCAN_STAGES = RAM_READ_LATENCY + 1;

  // reset leaves
  localparam int unsigned LEAVES = 4;
  localparam int unsigned LEAF_ISSUE = 0;
  localparam int unsigned LEAF_PATH = 1;
  localparam int unsigned LEAF_EXPONENT = 2;
  localparam int unsigned LEAF_RECIP = 3;

  if ((MEM_DEPTH < 2) || (MEM_DEPTH > MAX_MEM_DEPTH)) begin : g_depth_check
    $error("hmp_solve: MEM_DEPTH must be 2 to %0d", MAX_MEM_DEPTH);
  end

  // Entry (p, q), p <= q, lies in word base(p) + q - p with base(p + 1) = base(p) + N - p, so
  // every base steps by one addition as its index steps.
  function automatic addr_t base_up(addr_t base, index_t index);
    return base + addr_t'(N) - addr_t'(index);
  endfunction

  function automatic addr_t base_down(addr_t base, index_t index);
    return base - addr_t'(N + 1) + addr_t'(index);
  endfunction

  logic [LEAVES-1:0] leaf_rst_n;
  logic issue_rst_n;

  state_e state_q;
  state_e next_q;
  logic flush;
  logic abort_taken;
  logic abort_acked_q;

  // settings held for the run
  logic settings_clk;
  logic [4:0] lambda_q;
  logic [2:0] pivot_log2_q;
  logic [15:0] mu_q;
  logic [POWERS-1:0][PRESCALE_WIDTH-1:0] prescale_q;

  // loop counters and the words of their diagonal entries
  index_t row_q;
  index_t group_q;
  index_t inner_q;
  addr_t row_base_q;
  addr_t group_base_q;
  addr_t inner_base_q;
  index_t inner_count;
  logic final_q;
  logic slot_b_q;
  logic first_q;

  // exponents
  logic [EXP_WIDTH-1:0] current_exp_q;
  logic exp_ready_q;
  logic [$clog2(SCAN_STAGES+1)-1:0] exp_wait_q;
  shift_t scale_shift;
  shift_t scale_cross_shift;
  shift_t output_shift;
  logic [WINDOW_WIDTH-1:0] forward_window;
  logic [WINDOW_WIDTH-1:0] back_window;
  logic scanning;

  // products
  logic issuing;
  logic emit;
  logic group_end;
  logic pass_end;
  logic [OUTSTANDING_WIDTH-1:0] outstanding_q;
  logic drained;
  logic a_slot;
  logic a_capture;
  product_t b_slot;
  logic writing;
  logic write_now;

  // pivot
  logic pivot_clk;
  logic scaled_clk;
  logic signed [WIDE_WIDTH-1:0] pivot_q;
  logic [MANT_WIDTH-1:0] reference;
  logic pivot_valid;
  logic signed [WIDE_WIDTH-1:0] pivot_value;
  logic [EXP_WIDTH-1:0] pivot_exp;
  logic pivot_bad;
  logic [MANT_WIDTH-1:0] scaled_pivot_q;
  logic recip_start_q;
  logic recip_done;
  logic [MANT_WIDTH-1:0] recip_result;
  logic recip_issue;
  logic [MAC_LANES-1:0][MAC_WIDTH-2:0] recip_left;
  logic [MAC_LANES-1:0][MAC_WIDTH-2:0] recip_right;
  logic [MAC_LANES-1:0][ACC_WIDTH-1:0] recip_product;

  // path results
  logic result_valid;
  post_t result_post;
  logic [GRAM_DATA_WIDTH-1:0] result_wdata;
  logic [LENGTH_WIDTH-1:0] result_length;
  logic result_unfit;
  logic norm_valid;

  logic commit_q;
  logic range_fail_q;
  state_e resume;

  // handshake outputs
  logic done_q;
  logic reject_q;
  logic abort_ack_q;

  hmp_reset_leaves #(
      .LEAVES(LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign issue_rst_n = leaf_rst_n[LEAF_ISSUE];

  assign abort_taken = phase.abort && !abort_acked_q;
  assign flush = abort_taken || (state_q == REJECT);

  // products of a group
  always_comb begin
    case (state_q)
      PIVOT, ROW, FORWARD: inner_count = row_q;
      BACK: inner_count = index_t'(N - 1) - row_q;
      UPDATE: inner_count = index_t'(2);
      default: inner_count = '0;
    endcase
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

  assign drained = (outstanding_q == '0) && !result_valid && !scanning && !writing;

  // groups in flight
  always_ff @(posedge clk) begin
    if (!issue_rst_n || flush) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_WIDTH'(group_end) -
          OUTSTANDING_WIDTH'(write_now || pivot_valid);
    end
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
    if (!issue_rst_n || abort_taken || (state_q == IDLE)) begin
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
    if (!issue_rst_n) begin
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

  // settings
  hmp_clock_gate u_settings_gate (
      .clk(clk),
      .enable((state_q == IDLE) && phase.start),
      .gated_clk(settings_clk)
  );

  always_ff @(posedge settings_clk) begin
    lambda_q <= cfg.lambda;
    pivot_log2_q <= cfg.pivot_log2;
    mu_q <= cfg.mu;
    prescale_q <= cfg.prescale;
  end

  // sequence
  always_ff @(posedge clk) begin
    if (!issue_rst_n) begin
      state_q <= IDLE;
      next_q <= IDLE;
      row_q <= '0;
      group_q <= '0;
      inner_q <= '0;
      row_base_q <= '0;
      group_base_q <= '0;
      inner_base_q <= '0;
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

      if (abort_taken) begin
        state_q <= IDLE;
        slot_b_q <= 1'b0;
        abort_ack_q <= 1'b1;
        abort_acked_q <= 1'b1;
      end else begin
        case (state_q)
          IDLE: begin
            if (phase.start) begin
              row_q <= '0;
              group_q <= '0;
              row_base_q <= '0;
              group_base_q <= '0;
              slot_b_q <= 1'b0;
              state_q <= SCAN_DIAG;
            end
          end
          SCAN_DIAG, SCAN_CROSS: begin
            group_q <= group_q + 1'b1;
            group_base_q <= base_up(group_base_q, group_q);
            if (group_q == index_t'(N - 1)) begin
              state_q <= DRAIN;
              next_q  <= (state_q == SCAN_DIAG) ? SCAN_CROSS : SCALE;
            end
          end
          DRAIN: begin
            if (drained && ((resume == FORWARD) || (resume == SOLUTION)) && !exp_ready_q) begin
              state_q <= EXPONENT;
            end else if (drained) begin
              state_q <= resume;
              inner_q <= '0;
              inner_base_q <= '0;
              first_q <= 1'b1;
              slot_b_q <= 1'b0;
              final_q <= 1'b1;
              case (resume)
                SCAN_CROSS, SCALE_CROSS, COLUMN, OUTPUT, UPDATE: begin
                  group_q <= '0;
                  group_base_q <= '0;
                end
                SCALE: begin
                  row_q <= '0;
                  group_q <= '0;
                  row_base_q <= '0;
                  group_base_q <= '0;
                end
                ROW: begin
                  group_q <= row_q + 1'b1;
                  group_base_q <= base_up(row_base_q, row_q);
                end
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
              row_q <= '0;
              row_base_q <= '0;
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
                  inner_base_q <= base_up(inner_base_q, inner_q);
                  final_q <= inner_q + 1'b1 == inner_count;
                end else if (pass_end) begin
                  state_q <= DRAIN;
                  case (state_q)
                    SCALE: next_q <= SCALE_CROSS;
                    SCALE_CROSS: begin
                      next_q <= PIVOT;
                      row_q <= '0;
                      row_base_q <= '0;
                    end
                    COLUMN: next_q <= PIVOT;
                    PIVOT: next_q <= CHECK;
                    ROW: begin
                      next_q <= COLUMN;
                      row_q <= row_q + 1'b1;
                      row_base_q <= base_up(row_base_q, row_q);
                    end
                    FORWARD: next_q <= PSI;
                    PSI: begin
                      if (row_q == index_t'(N - 1)) begin
                        next_q <= BACK;
                      end else begin
                        next_q <= FORWARD;
                        row_q <= row_q + 1'b1;
                        row_base_q <= base_up(row_base_q, row_q);
                      end
                    end
                    BACK: next_q <= SOLUTION;
                    SOLUTION: begin
                      if (row_q == '0) begin
                        next_q <= OUTPUT;
                      end else begin
                        next_q <= BACK;
                        row_q <= row_q - 1'b1;
                        row_base_q <= base_down(row_base_q, row_q);
                      end
                    end
                    OUTPUT: next_q <= UPDATE;
                    default: next_q <= DONE;
                  endcase
                end else begin
                  inner_q <= '0;
                  group_q <= group_q + 1'b1;
                  inner_base_q <= '0;
                  group_base_q <= base_up(group_base_q, group_q);
                  case (state_q)
                    SCALE: begin
                      if (group_q == index_t'(N - 1)) begin
                        row_q <= row_q + 1'b1;
                        group_q <= row_q + 1'b1;
                        row_base_q <= base_up(row_base_q, row_q);
                        group_base_q <= base_up(row_base_q, row_q);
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

  // pivot before and after normalization
  hmp_clock_gate u_pivot_gate (
      .clk(clk),
      .enable(pivot_valid),
      .gated_clk(pivot_clk)
  );

  hmp_clock_gate u_scaled_gate (
      .clk(clk),
      .enable((state_q == NORMALIZE_WAIT) && result_valid),
      .gated_clk(scaled_clk)
  );

  always_ff @(posedge pivot_clk) begin
    pivot_q <= pivot_value;
  end

  always_ff @(posedge scaled_clk) begin
    scaled_pivot_q <= result_wdata[MANT_WIDTH-1:0];
  end

  hmp_solve_issue u_issue (
      .clk(clk),
      .rst_n(issue_rst_n),
      .flush(flush),
      .state(state_q),
      .row(row_q),
      .group(group_q),
      .inner(inner_q),
      .first(first_q),
      .last(final_q),
      .slot_b(slot_b_q),
      .emit(emit),
      .commit(commit_q),
      .row_base(row_base_q),
      .group_base(group_base_q),
      .inner_base(inner_base_q),
      .scale_shift(scale_shift),
      .scale_cross_shift(scale_cross_shift),
      .output_shift(output_shift),
      .current_exp(current_exp_q),
      .forward_window(forward_window),
      .back_window(back_window),
      .exp_write((state_q == CHECK) && !pivot_bad),
      .pivot_exp(pivot_exp),
      .exp_read((state_q == EXPONENT) && (exp_wait_q == '0)),
      .recip_result(recip_result),
      .scaled_pivot(scaled_pivot_q),
      .write_now(write_now),
      .result_addr(result_post.addr),
      .result_wdata(result_wdata),
      .gram_ram(gram_ram),
      .a_slot(a_slot),
      .a_capture(a_capture),
      .b_slot(b_slot),
      .writing(writing)
  );

  hmp_solve_exponent #(
      .MEM_DEPTH(MEM_DEPTH)
  ) u_exponent (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_EXPONENT]),
      .flush(flush),
      .state(state_q),
      .start(phase.start),
      .row(row_q),
      .group(group_q),
      .rdata(gram_ram.rdata),
      .lambda(lambda_q),
      .pivot_log2(pivot_log2_q),
      .prescale(prescale_q),
      .write_now(write_now),
      .result_track(result_post.track),
      .result_length(result_length),
      .pivot(pivot_q),
      .reference(reference),
      .pivot_bad(pivot_bad),
      .pivot_exp(pivot_exp),
      .scanning(scanning),
      .scale_shift(scale_shift),
      .scale_cross_shift(scale_cross_shift),
      .output_shift(output_shift),
      .forward_window(forward_window),
      .back_window(back_window)
  );

  // reciprocal products in the reciprocal step only
  hmp_solve_path u_path (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_PATH]),
      .flush(flush),
      .lambda(lambda_q),
      .mu(mu_q),
      .a_slot(a_slot),
      .a_capture(a_capture),
      .b_slot(b_slot),
      .rdata(gram_ram.rdata),
      .mac(mac),
      .recip_issue(recip_issue && (state_q == RECIPROCAL)),
      .recip_left(recip_left),
      .recip_right(recip_right),
      .recip_product(recip_product),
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
      .rst_n(leaf_rst_n[LEAF_RECIP]),
      .flush(flush),
      .start(recip_start_q),
      .value(scaled_pivot_q),
      .done(recip_done),
      .result(recip_result),
      .mac_issue(recip_issue),
      .mac_left(recip_left),
      .mac_right(recip_right),
      .mac_product(recip_product)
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
