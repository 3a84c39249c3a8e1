module hmp_align_chk #(
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,
    input hmp_pkg::phase_e phase,
    input logic idle,

    // phase handshake
    input logic start,
    input logic done,
    input logic reject,
    input hmp_pkg::reject_e reason,
    input logic abort,
    input logic abort_ack,
    input logic swapped,

    // capture rams and the shared array
    input logic ref_enable,
    input logic ref_write,
    input logic obs_enable,
    input logic obs_write,
    input logic [hmp_pkg::CAP_ADDR_WIDTH-1:0] ref_addr,
    input logic [hmp_pkg::CAP_ADDR_WIDTH-1:0] obs_addr,
    input logic mac_enable,
    input logic acc_valid,

    // in-place passes
    input logic pair_ready,
    input logic pending,
    input logic obs_arrive,
    input logic hold_valid,
    input logic filter,
    input logic divide_start,
    input logic divide_done,
    input logic divider_busy
);

  import hmp_pkg::*;

  localparam int unsigned WORDS = CAPTURE_LEN / 2;
  localparam int unsigned ABORT_LIMIT = 64;

  // schedule with every pipeline drain and division at its longest
  localparam int unsigned LAGS_PER_PASS = 2 * MAC_LANES;
  localparam int unsigned PASSES = (2 * ALIGN_MAX_LAG + 1 + LAGS_PER_PASS - 1) / LAGS_PER_PASS;
  localparam int unsigned SEARCH_READS = WORDS - ALIGN_MAX_LAG + MAC_LANES;
  localparam int unsigned FILTER_READS = WORDS + hmp_align_farrow_pkg::FARROW_TAPS / 2;
  localparam int unsigned TAP_ROUND = MAC_LATENCY + 2 + hmp_align_farrow_pkg::FARROW_TAPS;
  localparam int unsigned QUIET_WAIT = RAM_READ_LATENCY + MAC_LATENCY + 3;
  localparam int unsigned DIVIDE_WAIT = 17;
  localparam int unsigned PASS_CYCLES = SEARCH_READS + QUIET_WAIT + 1 + LAGS_PER_PASS;
  localparam int unsigned ALIGN_CYCLES = 1 + PASSES * PASS_CYCLES + 3 * DIVIDE_WAIT +
      3 * TAP_ROUND + 2 * FILTER_READS + 3 * WORDS + 3 * QUIET_WAIT + 17;

  logic running;
  logic [6:0] abort_wait;
  logic [17:0] answer_wait;

  // a phase runs from its start to its one answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      abort_wait <= '0;
    end else begin
      if (start) begin
        running <= 1'b1;
      end else if (done || reject || abort_ack) begin
        running <= 1'b0;
      end
      abort_wait <= (abort && !abort_ack) ? abort_wait + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_wait <= '0;
    end else if (start) begin
      answer_wait <= 18'd1;
    end else if (running && !(done || reject || abort_ack)) begin
      answer_wait <= (answer_wait == '1) ? answer_wait : answer_wait + 1'b1;
    end else begin
      answer_wait <= '0;
    end
  end

  // handshake
  answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> 32'(answer_wait) <= ALIGN_CYCLES);
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle && !running);
  one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({done, reject, abort_ack}));
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  reject_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reject |=> !reject);
  ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ack |=> !abort_ack);
  answer_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) (done || reject) |-> running);
  reason_with_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject ? reason == REJECT_ALIGN_RANGE : reason == REJECT_NONE);
  ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) abort_wait < 7'(ABORT_LIMIT));
  ack_only_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ack |-> $past(abort));
  idle_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ack |-> idle);
  never_swapped :
  assert property (@(posedge clk) disable iff (!rst_n) !swapped);

  // rams and array only while the phase runs, and only in alignment
  quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_enable || obs_enable || mac_enable) |-> running);
  owned_in_align :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_enable || obs_enable || mac_enable) |-> phase == PHASE_ALIGN);
  reference_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) ref_enable |-> !ref_write);
  reference_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_enable |-> {1'b0, ref_addr} < (CAP_ADDR_WIDTH + 1)'(WORDS));
  observation_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_enable |-> {1'b0, obs_addr} < (CAP_ADDR_WIDTH + 1)'(WORDS));
  write_is_access :
  assert property (@(posedge clk) disable iff (!rst_n) obs_write |-> obs_enable);
  array_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mac_enable |-> ##MAC_LATENCY acc_valid);

  // in-place passes never lose a word
  pair_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) pair_ready |-> !pending);
  element_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) filter && obs_arrive |-> !hold_valid);
  divider_free :
  assert property (@(posedge clk) disable iff (!rst_n) divide_start |-> !divider_busy);
  divider_answers :
  assert property (@(posedge clk) disable iff (!rst_n) divide_done |-> !divider_busy);

endmodule

bind hmp_align hmp_align_chk #(
    .CAPTURE_LEN(CAPTURE_LEN)
) u_align_chk (
    .clk(clk),
    .rst_n(rst_n && control_rst_n),
    .phase(cfg.phase),
    .idle(state == STATE_IDLE),
    .start(phase.start),
    .done(phase.done),
    .reject(phase.reject),
    .reason(phase.reason),
    .abort(phase.abort),
    .abort_ack(phase.abort_ack),
    .swapped(phase.swapped),
    .ref_enable(ref_ram.enable),
    .ref_write(ref_ram.write),
    .obs_enable(obs_ram.enable),
    .obs_write(obs_ram.write),
    .ref_addr(ref_ram.addr),
    .obs_addr(obs_ram.addr),
    .mac_enable(mac.enable),
    .acc_valid(mac.acc_valid),
    .pair_ready(pair_ready),
    .pending(pending),
    .obs_arrive(obs_arrive),
    .hold_valid(hold_valid),
    .filter(state == STATE_FILTER),
    .divide_start(u_fit.divide_start),
    .divide_done(divide_done),
    .divider_busy(u_fit.u_divider.busy)
);
