module hmp_obs_chk (
    input logic clk,
    input logic rst_n,
    input hmp_pkg::phase_e phase,

    // capture ram ports of the phases
    input logic align_enable,
    input logic gram_enable,
    input logic ref_enable,
    input logic ref_write,
    input logic obs_enable,
    input logic obs_write,

    // capture, and the requests that end it
    input logic capture_start,
    input logic capture_discard,
    input logic capture_end,
    input logic capture_arm,
    input logic abort,
    input logic guard_tripped,

    // dc estimate
    input logic dc_enable,
    input logic dc_hold,
    input logic [2*(hmp_pkg::OBS_WIDTH+16)-1:0] dc_value,

    // window
    input logic win_req,
    input logic win_write,
    input logic win_ack,
    input logic win_err,
    input logic [31:0] win_rdata
);

  import hmp_pkg::*;

  localparam int unsigned WINDOW_LIMIT = 8;

  logic [3:0] win_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_wait <= '0;
    end else begin
      win_wait <= (win_req && !win_ack) ? win_wait + 1'b1 : '0;
    end
  end

  // the capture rams belong to one phase at a time
  assert property (@(posedge clk) disable iff (!rst_n) align_enable |-> phase == PHASE_ALIGN);
  assert property (@(posedge clk) disable iff (!rst_n) gram_enable |-> phase == PHASE_ACCUM);
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_enable || obs_enable) |-> phase != PHASE_WAIT);
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ref_enable && ref_write) || (obs_enable && obs_write))
      |-> phase inside {PHASE_CAPTURE, PHASE_ALIGN, PHASE_ACCUM});

  // capture events
  assert property (@(posedge clk) disable iff (!rst_n) capture_start |-> capture_arm);
  assert property (@(posedge clk) disable iff (!rst_n) capture_start |=> !capture_start);
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_discard && capture_end));
  // The end and discard events are registered, so they belong to the capture of the cycle
  // before. The sequencer may leave CAPTURE in that cycle only for an abort or a trip, and it
  // then ignores the event.
  assert property (@(posedge clk) disable iff (!rst_n) (capture_discard || capture_end) |-> $past(
      phase == PHASE_CAPTURE
  ) && (phase == PHASE_CAPTURE || $past(
      abort || guard_tripped
  )));

  // dc estimate, cleared by a low enable even without a pair, held between updates
  assert property (@(posedge clk) disable iff (!rst_n) !dc_enable |=> dc_value == '0);
  assert property (@(posedge clk) disable iff (!rst_n) dc_hold |=> $stable(dc_value));

  // window answers
  assert property (@(posedge clk) disable iff (!rst_n) win_ack |-> win_req);
  assert property (@(posedge clk) disable iff (!rst_n) win_ack |=> !win_ack);
  assert property (@(posedge clk) disable iff (!rst_n) win_err |-> win_ack);
  assert property (@(posedge clk) disable iff (!rst_n) win_req && win_write |-> !win_ack || win_err);
  assert property (@(posedge clk) disable iff (!rst_n) win_rdata != '0 |-> win_ack && !win_err);
  assert property (@(posedge clk) disable iff (!rst_n) win_wait < 4'(WINDOW_LIMIT));

endmodule

bind hmp_obs hmp_obs_chk u_obs_chk (
    .clk(clk),
    .rst_n(rst_n && (&leaf_rst_n)),
    .phase(cfg.phase),
    .align_enable(align_ref_ram.enable || align_obs_ram.enable),
    .gram_enable(gram_ref_ram.enable || gram_obs_ram.enable),
    .ref_enable(ref_enable),
    .ref_write(ref_write),
    .obs_enable(obs_enable),
    .obs_write(obs_write),
    .capture_start(cfg.capture_start),
    .capture_discard(capture_discard_q),
    .capture_end(capture_end_q),
    .capture_arm(capture_arm),
    .abort(cfg.abort),
    .guard_tripped(cfg.guard_tripped),
    .dc_enable(cfg.dc_enable),
    .dc_hold(cfg.dc_enable && !(raw_valid_q && !raw_frozen_q)),
    .dc_value(dc_q),
    .win_req(cap_win.req),
    .win_write(cap_win.write),
    .win_ack(cap_win.ack),
    .win_err(cap_win.err),
    .win_rdata(cap_win.rdata)
);
