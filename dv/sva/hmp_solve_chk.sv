module hmp_solve_chk #(
    parameter int unsigned MEM_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input hmp_pkg::phase_e phase,
    input logic start,
    input logic done,
    input logic reject,
    input hmp_pkg::reject_e reason,
    input logic abort,
    input logic abort_ack,
    input logic swapped,
    input logic ram_enable,
    input logic ram_write,
    input logic [hmp_pkg::GRAM_ADDR_WIDTH-1:0] ram_addr,
    input logic mac_enable,
    input logic mac_valid,
    input logic issue_valid,
    input logic issue_last,
    input logic combine_valid,
    input logic norm_valid,
    input logic tag_valid,
    input logic tag_last,
    input logic range_fail,
    input logic pivot_check,
    input logic [hmp_solve_pkg::WIDE_WIDTH-1:0] pivot,
    input logic [hmp_solve_pkg::MANT_WIDTH-1:0] reference
);

  import hmp_pkg::*;

  localparam int unsigned ABORT_LIMIT = 64;
  localparam int unsigned CUR_FIRST = GRAM_VEC_BASE + VEC_CUR * 32;
  localparam int unsigned NEW_FIRST = GRAM_VEC_BASE + VEC_NEW * 32;
  localparam int unsigned LS_LAST = GRAM_VEC_BASE + VEC_LS * 32 + 31;
  // cycles from the start to the done or reject, with N coefficients
  localparam int unsigned N = COEF_PER_BRANCH * 2 * MEM_DEPTH;
  localparam int unsigned SOLVE_CYCLES = (2 * N * N * N + 39 * N * N + 1135 * N + 372) / 6;

  logic running;
  logic [$clog2(ABORT_LIMIT+1)-1:0] abort_wait;
  logic [MAC_LATENCY-1:0] last_history;
  logic [15:0] answer_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      abort_wait <= '0;
      last_history <= '0;
    end else begin
      if (done || reject || abort_ack) begin
        running <= 1'b0;
      end
      if (start) begin
        running <= 1'b1;
      end
      abort_wait   <= (abort && !abort_ack) ? abort_wait + 1'b1 : '0;
      last_history <= {last_history[MAC_LATENCY-2:0], issue_valid && issue_last};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_wait <= '0;
    end else if (start) begin
      answer_wait <= 16'd1;
    end else if (running && !(done || reject || abort_ack)) begin
      answer_wait <= (answer_wait == '1) ? answer_wait : answer_wait + 1'b1;
    end else begin
      answer_wait <= '0;
    end
  end

  // Answers are single pulses. An abort that meets a done or reject is still acknowledged in
  // the next cycle, because the sequencer discards that answer and waits for the acknowledge.
  answer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done || reject || abort_ack) |=> !(done || reject) &&
      (!abort_ack || $past(
      abort && (done || reject)
  )));

  one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({done, reject, abort_ack}));

  answer_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) (done || reject) |-> running);

  reject_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject |-> (reason == (range_fail ? REJECT_COEF_RANGE : REJECT_PIVOT)));

  // c_new and c_ls are written only once every staged component fitted
  vectors_after_range_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_enable && ram_write && (32'(ram_addr) >= NEW_FIRST) && (32'(ram_addr) <= LS_LAST)) |-> !range_fail);

  answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> 32'(answer_wait) <= SOLVE_CYCLES);

  abort_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(abort_wait) < ABORT_LIMIT);

  quiet_at_abort_ack :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ack |-> !(ram_enable || mac_enable));

  no_swapped :
  assert property (@(posedge clk) disable iff (!rst_n) !swapped);

  // ram and array in the own phase only, and c_cur never written
  ram_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) ram_enable |-> phase == PHASE_SOLVE);

  mac_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) mac_enable |-> phase == PHASE_SOLVE);

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> !(ram_enable || mac_enable));

  current_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_enable && ram_write) |-> !((32'(ram_addr) >= CUR_FIRST) && (32'(ram_addr) < CUR_FIRST + 32)));

  // the array answers every group exactly MAC_LATENCY cycles after its last product
  array_latency :
  assert property (@(posedge clk) disable iff (!rst_n) last_history[MAC_LATENCY-1] |-> mac_valid);

  combine_follows_group :
  assert property (@(posedge clk) disable iff (!rst_n) combine_valid |-> $past(
      last_history[MAC_LATENCY-1]
  ));

  // a pivot to normalize takes the combine stage only when no group result enters it
  norm_alone :
  assert property (@(posedge clk) disable iff (!rst_n) norm_valid |-> !(tag_valid && tag_last));

  // the pivot test is registered, so its operands hold for a clock before CHECK
  pivot_test_current :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_check |-> $stable(
      pivot
  ) && $stable(
      reference
  ));

endmodule

bind hmp_solve hmp_solve_chk #(
    .MEM_DEPTH(MEM_DEPTH)
) u_solve_chk (
    .clk(clk),
    .rst_n(rst_n && issue_rst_n),
    .phase(cfg.phase),
    .start(phase.start),
    .done(phase.done),
    .reject(phase.reject),
    .reason(phase.reason),
    .abort(phase.abort),
    .abort_ack(phase.abort_ack),
    .swapped(phase.swapped),
    .ram_enable(gram_ram.enable),
    .ram_write(gram_ram.write),
    .ram_addr(gram_ram.addr),
    .mac_enable(mac.enable),
    .mac_valid(mac.acc_valid),
    .issue_valid(u_path.issue_q.valid),
    .issue_last(u_path.issue_q.last),
    .combine_valid(u_path.combine1_valid_q),
    .norm_valid(u_path.norm_valid),
    .tag_valid(u_path.mac_tag_q[hmp_pkg::MAC_LATENCY-1].valid),
    .tag_last(u_path.mac_tag_q[hmp_pkg::MAC_LATENCY-1].last),
    .range_fail(range_fail_q),
    .pivot_check(state_q == hmp_solve_pkg::CHECK),
    .pivot(pivot_q),
    .reference(reference)
);
