module hmp_solve_fv #(
    parameter int unsigned MEM_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input logic [15:0] mu,
    input logic [4:0] lambda,
    input logic [2:0] pivot_log2,
    input logic [hmp_pkg::POWERS-1:0][hmp_pkg::PRESCALE_WIDTH-1:0] prescale,
    input hmp_pkg::phase_e cfg_phase,
    input logic [hmp_pkg::GRAM_DATA_WIDTH-1:0] ram_rdata,
    input logic acc_valid,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_re,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_im
);

  import hmp_pkg::*;

  `include "hmp_adapt_fv_client.svh"

  // gram ram port
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) gram_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.grant = 1'b0;
  assign cfg.mu = mu;
  assign cfg.lambda = lambda;
  assign cfg.pivot_log2 = pivot_log2;
  assign cfg.prescale = prescale;
  assign gram_ram.rdata = ram_rdata;

  hmp_solve #(
      .MEM_DEPTH(MEM_DEPTH)
  ) u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .cfg(cfg),
      .gram_ram(gram_ram),
      .mac(mac)
  );

  // The result path has no stall, so a group's result comes a fixed number of cycles after the
  // slot of its last product, two cycles earlier for a pivot.
  localparam int unsigned RESULT_LATENCY = RAM_READ_LATENCY + MAC_LATENCY + 6;
  localparam int unsigned PIVOT_LATENCY = RESULT_LATENCY - 2;

  // Cycle bound of a solve. The cycles still to come are bounded from the schedule position:
  // two per product, one per result write that can take an issue slot, and a fixed drain after
  // every pass, with the pivot, reciprocal and exponent steps at their fixed lengths. Every
  // cycle lowers the bound by at least one, so the cycles since the start plus the bound never
  // exceed SOLVE_CYCLES. The reciprocal lengths are those of its default three Newton steps of
  // four pieces each.
  localparam int unsigned N = COEF_PER_BRANCH * 2 * MEM_DEPTH;
  localparam int unsigned SCAN_STAGES = RAM_READ_LATENCY + 1;
  localparam int unsigned WRITE_DRAIN = RESULT_LATENCY + 2;
  localparam int unsigned PIVOT_DRAIN = RESULT_LATENCY - 1;
  localparam int unsigned RECIP_TIMES = 4 + 2;
  localparam int unsigned RECIP_STEP = 2 * RECIP_TIMES + 2;
  localparam int unsigned RECIP_CYCLES = 4 + 3 * RECIP_STEP;
  localparam int unsigned NORM_CYCLES = 4;
  localparam int unsigned PIVOT_TAIL = 2 + NORM_CYCLES + RECIP_CYCLES + 3;
  localparam int unsigned EXP_DETOUR = SCAN_STAGES + 2;
  localparam int unsigned SCAN_COST = N + SCAN_STAGES + 1;
  localparam int unsigned SCALE_COST = 3 * N * (N + 1) / 2 - 1 + WRITE_DRAIN;
  localparam int unsigned VECTOR_COST = 3 * N - 1 + WRITE_DRAIN;
  localparam int unsigned UPDATE_COST = 7 * N - 1 + WRITE_DRAIN;
  localparam int unsigned FINAL_ONE = VECTOR_COST + UPDATE_COST + 1;
  localparam int unsigned FINAL_TWO = 2 * (VECTOR_COST + UPDATE_COST) + 1;
  localparam int unsigned SOLVE_CYCLES = (2 * N * N * N + 39 * N * N + 1135 * N + 372) / 6;

  // The leaves are copies of one register, and only their arbitrary values before the first
  // clock can differ, so they are assumed equal. The checks follow the leaves, because the unit
  // leaves reset one cycle after its rst_n rises.
  always_comb begin
    assume ((&u_solve.leaf_rst_n) || !(|u_solve.leaf_rst_n));
  end

  hmp_phase_fv_chk #(
      .USES(2),
      .ANSWER_LIMIT(SOLVE_CYCLES)
  ) u_phase_chk (
      .clk  (clk),
      .rst_n(u_solve.issue_rst_n),
      .phase(phase),
      .idle (u_solve.state_q == 5'd0),
      .uses ({mac.enable, gram_ram.enable})
  );

  logic [RESULT_LATENCY-1:0] group_q;
  logic [RESULT_LATENCY-1:0] pivot_q;
  logic [RESULT_LATENCY-1:0] ram_groups;
  logic [RESULT_LATENCY-1:0] pivot_groups;
  logic [3:0] groups_in_flight;

  always_ff @(posedge clk) begin
    if (!u_solve.issue_rst_n || u_solve.flush) begin
      group_q <= '0;
      pivot_q <= '0;
    end else begin
      group_q <= {group_q[RESULT_LATENCY-2:0], u_solve.group_end};
      pivot_q <= {pivot_q[RESULT_LATENCY-2:0], u_solve.state_q == 5'd6};
    end
  end

  assign ram_groups = group_q & ~pivot_q;
  assign pivot_groups = group_q & pivot_q & RESULT_LATENCY'((1 << PIVOT_LATENCY) - 1);
  assign groups_in_flight = 4'($countones(ram_groups)) + 4'($countones(pivot_groups));

  result_latency :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_solve.write_now == ram_groups[RESULT_LATENCY-1]));

  pivot_latency :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_solve.pivot_valid == pivot_groups[PIVOT_LATENCY-1]));

  // induction helpers: the group count is the groups in flight
  outstanding_counts_groups :
  assert property (@(posedge clk) !u_phase_chk.check || (u_solve.outstanding_q == groups_in_flight));

  drain_resumes :
  assert property (@(posedge clk) !u_phase_chk.check || (u_solve.state_q != 5'd20) ||
      (u_solve.resume != 5'd0));

  // cycles of the passes
  typedef logic [15:0] count_t;
  typedef logic [N:0][15:0] table_t;

  function automatic int unsigned row_cost(int unsigned r);
    return (r + 2 <= N) ? 2 * (r + 1) * (N - 1 - r) + (N - 2 - r) + WRITE_DRAIN : 0;
  endfunction

  function automatic int unsigned factor_cost(int unsigned r);
    return ((r > 0) ? 3 * r - 1 + WRITE_DRAIN : 0) + 2 * (r + 1) + PIVOT_DRAIN + PIVOT_TAIL +
        row_cost(r);
  endfunction

  // tables by row: the factor from a row on, the forward pairs from a row on, the backward pairs
  // below a row, the row pass, and the scale groups after a row
  function automatic table_t make_table(int unsigned kind);
    table_t result;
    int unsigned sum;
    result = '0;
    sum = 0;
    for (int r = N - 1; r >= 0; r--) begin
      case (kind)
        0: sum += factor_cost(r);
        1: sum += EXP_DETOUR + 2 * (r + 1) + 2 * WRITE_DRAIN + 2;
        default: sum = 0;
      endcase
      result[r] = 16'(sum);
    end
    sum = 0;
    for (int r = 0; r <= N; r++) begin
      case (kind)
        2: result[r] = 16'(sum);
        3: result[r] = 16'(row_cost(r));
        4: result[r] = 16'((r < N) ? (N - 1 - r) * (N - r) / 2 : 0);
        default: ;
      endcase
      if (r < N) begin
        sum += 2 * (N - r) + EXP_DETOUR + 2 * WRITE_DRAIN + 2;
      end
    end
    return result;
  endfunction

  localparam table_t FACTOR_FROM = make_table(0);
  localparam table_t FORWARD_FROM = make_table(1);
  localparam table_t BACK_BELOW = make_table(2);
  localparam table_t ROW_COST = make_table(3);
  localparam table_t SCALE_AFTER = make_table(4);
  localparam int unsigned SUBSTITUTION = FORWARD_FROM[0] + BACK_BELOW[N];

  if (1 + 2 * SCAN_COST + SCALE_COST + VECTOR_COST + FACTOR_FROM[0] + SUBSTITUTION + FINAL_TWO !=
      SOLVE_CYCLES) begin : g_bound_check
    $error("hmp_solve_fv: the schedule does not sum to SOLVE_CYCLES");
  end

  // cycles from the first cycle of a pass, which starts at row r, to the answer
  function automatic count_t from_pass(hmp_solve_pkg::state_e pass, hmp_solve_pkg::index_t r,
                                       logic last);
    count_t tail;
    tail = 16'(SUBSTITUTION + FINAL_TWO);
    case (pass)
      hmp_solve_pkg::SCAN_CROSS:
      return 16'(SCAN_COST + SCALE_COST + VECTOR_COST + FACTOR_FROM[0]) + tail;
      hmp_solve_pkg::SCALE: return 16'(SCALE_COST + VECTOR_COST + FACTOR_FROM[0]) + tail;
      hmp_solve_pkg::SCALE_CROSS: return 16'(VECTOR_COST + FACTOR_FROM[0]) + tail;
      hmp_solve_pkg::COLUMN: return FACTOR_FROM[r] + tail;
      hmp_solve_pkg::PIVOT:
      return FACTOR_FROM[r] - ((r == '0) ? 16'd0 : 16'(3 * r) + 16'(WRITE_DRAIN - 1)) + tail;
      hmp_solve_pkg::CHECK: return 16'(PIVOT_TAIL) + ROW_COST[r] + FACTOR_FROM[r+1] + tail;
      hmp_solve_pkg::ROW: return ROW_COST[r] + FACTOR_FROM[r+1] + tail;
      hmp_solve_pkg::FORWARD:
      return FORWARD_FROM[r] - 16'(EXP_DETOUR) + 16'(BACK_BELOW[N] + FINAL_TWO);
      hmp_solve_pkg::PSI:
      return 16'(2 + WRITE_DRAIN) + FORWARD_FROM[r+1] + 16'(BACK_BELOW[N] + FINAL_TWO);
      hmp_solve_pkg::BACK: return BACK_BELOW[r+1] + 16'(FINAL_TWO);
      hmp_solve_pkg::SOLUTION: return 16'(2 + WRITE_DRAIN) + BACK_BELOW[r] + 16'(FINAL_TWO);
      hmp_solve_pkg::OUTPUT: return last ? 16'(FINAL_ONE) : 16'(FINAL_TWO);
      hmp_solve_pkg::UPDATE: return 16'(UPDATE_COST) + (last ? 16'd1 : 16'(FINAL_ONE));
      hmp_solve_pkg::DONE, hmp_solve_pkg::REJECT: return 16'd1;
      default: return '0;
    endcase
  endfunction

  // cycles a whole pass takes, its drain included
  function automatic count_t pass_cost(hmp_solve_pkg::state_e pass, hmp_solve_pkg::index_t r);
    case (pass)
      hmp_solve_pkg::SCALE: return 16'(SCALE_COST);
      hmp_solve_pkg::SCALE_CROSS, hmp_solve_pkg::OUTPUT: return 16'(VECTOR_COST);
      hmp_solve_pkg::UPDATE: return 16'(UPDATE_COST);
      hmp_solve_pkg::COLUMN: return 16'(3 * r) + 16'(WRITE_DRAIN - 1);
      hmp_solve_pkg::PIVOT: return 16'(2 * (r + 1)) + 16'(PIVOT_DRAIN);
      hmp_solve_pkg::ROW: return ROW_COST[r];
      hmp_solve_pkg::FORWARD: return 16'(2 * (r + 1)) + 16'(WRITE_DRAIN);
      hmp_solve_pkg::BACK: return 16'(2 * (N - r)) + 16'(WRITE_DRAIN);
      default: return 16'(2 + WRITE_DRAIN);
    endcase
  endfunction

  // cycles the reciprocal unit still takes, down to one in the cycle of its done
  function automatic count_t recip_left(logic [2:0] state, logic [1:0] iteration, logic [2:0] piece,
                                        logic done);
    count_t step;
    step = 16'(RECIP_STEP) * 16'(iteration);
    case (state)
      3'd0: return done ? 16'd1 : 16'(RECIP_CYCLES);
      3'd1: return 16'(RECIP_CYCLES - 1);
      3'd2: return 16'(RECIP_CYCLES - 2) - step - 16'(piece);
      3'd3: return 16'(RECIP_CYCLES - 2 - RECIP_TIMES) - step;
      3'd4: return 16'(RECIP_CYCLES - 3 - RECIP_TIMES) - step - 16'(piece);
      3'd5: return 16'(RECIP_CYCLES - 3 - 2 * RECIP_TIMES) - step;
      default: return 16'd2;
    endcase
  endfunction

  hmp_solve_pkg::state_e state;
  hmp_solve_pkg::index_t row;
  hmp_solve_pkg::index_t group;
  hmp_solve_pkg::index_t inner;
  logic issuing;
  count_t products;
  count_t groups_after;
  count_t drain_left;
  count_t remaining;
  logic last_pass;
  logic [RESULT_LATENCY-1:0] in_flight;
  logic [SCAN_STAGES-1:0] scans;
  hmp_solve_pkg::state_e state_before_q;
  logic [5:0] state_age_q;
  logic [5:0] state_age;

  assign state = u_solve.state_q;
  assign row = u_solve.row_q;
  assign group = u_solve.group_q;
  assign inner = u_solve.inner_q;
  assign issuing = u_solve.issuing;
  assign in_flight = ram_groups | pivot_groups;
  assign scans = u_solve.u_exponent.scan_valid_q;
  assign last_pass = u_solve.commit_q || (u_solve.next_q == hmp_solve_pkg::DONE);

  // cycles in the current state
  assign state_age = (state == state_before_q) ? state_age_q + 1'b1 : '0;

  always_ff @(posedge clk) begin
    state_before_q <= state;
    state_age_q <= state_age;
  end

  // products of a group and groups after the current one
  always_comb begin
    case (state)
      hmp_solve_pkg::PIVOT, hmp_solve_pkg::ROW, hmp_solve_pkg::FORWARD: products = 16'(row) + 1'b1;
      hmp_solve_pkg::BACK: products = 16'(N) - 16'(row);
      hmp_solve_pkg::UPDATE: products = 16'd3;
      default: products = 16'd1;
    endcase
    case (state)
      hmp_solve_pkg::SCALE: groups_after = 16'(N - 1) - 16'(group) + SCALE_AFTER[row];
      hmp_solve_pkg::SCALE_CROSS, hmp_solve_pkg::ROW, hmp_solve_pkg::OUTPUT, hmp_solve_pkg::UPDATE:
      groups_after = 16'(N - 1) - 16'(group);
      hmp_solve_pkg::COLUMN: groups_after = 16'(row) - 16'(group) - 16'd1;
      default: groups_after = '0;
    endcase
  end

  // cycles left in a drain, from its youngest group or scan read
  always_comb begin
    drain_left = 16'd1 + 16'(u_solve.writing);
    for (int stage = SCAN_STAGES - 1; stage >= 0; stage--) begin
      if (scans[stage]) begin
        drain_left = 16'(SCAN_STAGES + 1 - stage);
      end
    end
    for (int stage = RESULT_LATENCY - 1; stage >= 0; stage--) begin
      if (in_flight[stage]) begin
        drain_left = pivot_q[stage] ? 16'(RESULT_LATENCY - 1 - stage) :
            16'(RESULT_LATENCY + 2 - stage);
      end
    end
  end

  always_comb begin
    remaining = '0;
    if (issuing) begin
      remaining = 16'd2 * (products - 16'(inner)) - 16'(u_solve.slot_b_q) +
          (16'd2 * products + 16'd1) * groups_after + 16'($countones(ram_groups)) +
          16'((state == hmp_solve_pkg::PIVOT) ? PIVOT_DRAIN : WRITE_DRAIN) +
          from_pass(state, row, u_solve.commit_q) - pass_cost(state, row);
    end else begin
      case (state)
        hmp_solve_pkg::SCAN_DIAG:
        remaining = 16'(N) - 16'(group) + 16'(SCAN_STAGES + 1) +
            from_pass(hmp_solve_pkg::SCAN_CROSS, row, 1'b0);
        hmp_solve_pkg::SCAN_CROSS:
        remaining = 16'(N) - 16'(group) + 16'(SCAN_STAGES + 1) +
            from_pass(hmp_solve_pkg::SCALE, row, 1'b0);
        hmp_solve_pkg::DRAIN: begin
          remaining = drain_left + from_pass(u_solve.resume, row, last_pass);
          if ((u_solve.resume inside {hmp_solve_pkg::FORWARD, hmp_solve_pkg::SOLUTION}) &&
              !u_solve.exp_ready_q) begin
            remaining = remaining + 16'(EXP_DETOUR);
          end
        end
        hmp_solve_pkg::EXPONENT:
        remaining = 16'(SCAN_STAGES + 2) - 16'(u_solve.exp_wait_q) +
            from_pass(u_solve.next_q, row, 1'b0);
        hmp_solve_pkg::CHECK: remaining = from_pass(hmp_solve_pkg::CHECK, row, 1'b0);
        hmp_solve_pkg::NORMALIZE: remaining = from_pass(hmp_solve_pkg::CHECK, row, 1'b0) - 16'd1;
        hmp_solve_pkg::NORMALIZE_WAIT:
        remaining = from_pass(hmp_solve_pkg::CHECK, row, 1'b0) - 16'd2 - 16'(state_age);
        hmp_solve_pkg::RECIPROCAL:
        remaining = from_pass(
          hmp_solve_pkg::CHECK, row, 1'b0
        ) - 16'(2 + NORM_CYCLES) - 16'(RECIP_CYCLES) + recip_left(
          u_solve.u_recip.state_q,
          u_solve.u_recip.iteration_q,
          u_solve.u_recip.piece_q,
          u_solve.u_recip.done
        );
        hmp_solve_pkg::DIAG_WRITE:
        remaining = from_pass(hmp_solve_pkg::CHECK, row, 1'b0) -
            16'(2 + NORM_CYCLES + RECIP_CYCLES);
        hmp_solve_pkg::DONE, hmp_solve_pkg::REJECT: remaining = 16'd1;
        default: remaining = '0;
      endcase
    end
  end

  solve_in_bound :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.waiting_q ||
      (21'(u_phase_chk.answer_wait_q) + 21'(remaining) <= 21'(SOLVE_CYCLES)));

  // induction helpers: busy while waiting, counters in range in every pass, and each short step
  // within its length
  busy_while_waiting :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.waiting_q ||
      (state != hmp_solve_pkg::IDLE) || phase.done || phase.reject || phase.abort_ack);

  logic position_valid;

  always_comb begin
    position_valid = state <= hmp_solve_pkg::REJECT;
    if (state != hmp_solve_pkg::IDLE) begin
      position_valid = position_valid && (32'(row) < N);
    end
    case (state)
      hmp_solve_pkg::SCAN_DIAG, hmp_solve_pkg::SCAN_CROSS, hmp_solve_pkg::SCALE_CROSS,
          hmp_solve_pkg::OUTPUT, hmp_solve_pkg::UPDATE:
      position_valid = position_valid && (32'(group) < N);
      hmp_solve_pkg::SCALE: position_valid = position_valid && (group >= row) && (32'(group) < N);
      hmp_solve_pkg::ROW: position_valid = position_valid && (group > row) && (32'(group) < N);
      hmp_solve_pkg::COLUMN: position_valid = position_valid && (group < row);
      default: ;
    endcase
    if (issuing) begin
      position_valid = position_valid && (16'(inner) < products) &&
          (u_solve.final_q == (16'(inner) + 16'd1 == products));
    end
  end

  position_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || position_valid);

  drain_next_valid :
  assert property (@(posedge clk) !u_phase_chk.check || (state != hmp_solve_pkg::DRAIN) ||
      ((u_solve.next_q inside {hmp_solve_pkg::SCAN_CROSS, hmp_solve_pkg::SCALE,
       hmp_solve_pkg::SCALE_CROSS, hmp_solve_pkg::PIVOT, hmp_solve_pkg::CHECK, hmp_solve_pkg::COLUMN,
       hmp_solve_pkg::FORWARD, hmp_solve_pkg::PSI, hmp_solve_pkg::BACK, hmp_solve_pkg::SOLUTION,
       hmp_solve_pkg::OUTPUT, hmp_solve_pkg::UPDATE, hmp_solve_pkg::DONE}) ||
       ((u_solve.next_q == hmp_solve_pkg::ROW) && (32'(row) < N - 1))) &&
      ((u_solve.next_q != hmp_solve_pkg::COLUMN) || (row != '0)));

  exponent_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != hmp_solve_pkg::EXPONENT) ||
      ((32'(u_solve.exp_wait_q) <= SCAN_STAGES) &&
       (u_solve.next_q inside {hmp_solve_pkg::FORWARD, hmp_solve_pkg::SOLUTION})));

  normalize_in_time :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (state != hmp_solve_pkg::NORMALIZE_WAIT) || (32'(state_age) < NORM_CYCLES));

  // the reciprocal unit runs only in the reciprocal step, with its counters in range
  recip_in_step :
  assert property (@(posedge clk) !u_phase_chk.check || (state == hmp_solve_pkg::RECIPROCAL) ||
      ((u_solve.u_recip.state_q == 3'd0) && !u_solve.u_recip.done && !u_solve.recip_start_q));

  recip_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != hmp_solve_pkg::RECIPROCAL) ||
      ((u_solve.u_recip.state_q != 3'd7) &&
       (!(u_solve.u_recip.state_q inside {3'd1, 3'd2, 3'd3, 3'd4, 3'd5}) ||
        (u_solve.u_recip.iteration_q < 2'd3)) &&
       (!(u_solve.u_recip.state_q inside {3'd2, 3'd4}) || (u_solve.u_recip.piece_q < 3'(RECIP_TIMES))) &&
       ((u_solve.u_recip.state_q != 3'd0) || (u_solve.recip_start_q != u_solve.u_recip.done))));

endmodule
