module hmp_lutgen_fv #(
    parameter int unsigned MEM_DEPTH   = 2,
    parameter int unsigned LUT_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input logic grant,
    input hmp_pkg::phase_e cfg_phase,
    input logic adapt_busy,
    input logic [hmp_pkg::GAIN_BOUND_WIDTH-1:0] gain_bound,
    input logic [hmp_pkg::SAMPLE_WIDTH-1:0] peak,
    input logic [hmp_pkg::GRAM_DATA_WIDTH-1:0] ram_rdata,
    input logic acc_valid,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_re,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_im,
    input logic swap_ack
);

  import hmp_pkg::*;

  hmp_phase_if phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_adapt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) gram_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_mac_if mac (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_lut_if lut (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.start = start;
  assign phase.abort = abort;
  assign phase.grant = grant;
  assign cfg.phase = cfg_phase;
  assign cfg.adapt_busy = adapt_busy;
  assign cfg.gain_bound = gain_bound;
  assign cfg.peak = peak;
  assign gram_ram.rdata = ram_rdata;
  assign mac.acc_valid = acc_valid;
  assign mac.acc_re = acc_re;
  assign mac.acc_im = acc_im;
  assign lut.swap_ack = swap_ack;

  hmp_lutgen #(
      .MEM_DEPTH  (MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES)
  ) u_lutgen (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .cfg(cfg),
      .gram_ram(gram_ram),
      .mac(mac),
      .lut(lut)
  );

  hmp_phase_fv_chk #(
      .USES(4),
      .HAS_GRANT(1'b1)
  ) u_phase_chk (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .abort(abort),
      .grant(grant),
      .done(phase.done),
      .reject(phase.reject),
      .abort_ack(phase.abort_ack),
      .swapped(phase.swapped),
      .uses({mac.enable, gram_ram.enable, lut.write, lut.swap_req})
  );

  // the predistorter acknowledges only a pending swap request
  always_comb begin
    if (u_phase_chk.check) begin
      assume (!swap_ack || lut.swap_req);
    end
  end

  // A swap request is held until its acknowledge, and no shadow write follows it, so a
  // write never meets the copy that the request starts.
  logic swap_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_req_q <= 1'b0;
    end else begin
      swap_req_q <= lut.swap_req && !swap_ack;
    end
  end

  swap_req_held :
  assert property (@(posedge clk) !u_phase_chk.check || !swap_req_q || lut.swap_req);

  no_write_with_swap :
  assert property (@(posedge clk) !u_phase_chk.check || !lut.write ||
      !(lut.swap_req || swap_req_q || u_phase_chk.granted_q));

  pass_or_stale :
  assert property (@(posedge clk) !u_phase_chk.check || !(lut.build_pass && lut.mark_stale));

  pass_with_done :
  assert property (@(posedge clk) !u_phase_chk.check || (lut.build_pass == phase.done));

  // induction helpers, the build's states: IDLE, SETUP, PREFETCH, RUN, DRAIN, DECIDE,
  // WAIT_GRANT, SWAP, COPY and SWAPPED
  logic [3:0] state;
  logic running;
  logic pipeline_busy;

  assign state = u_lutgen.state_q;
  assign running = state inside {4'd2, 4'd3, 4'd4};
  assign pipeline_busy = u_lutgen.tag_q[0].valid || u_lutgen.tag_q[1].valid ||
      u_lutgen.tag_q[2].valid || u_lutgen.tag_q[3].valid || u_lutgen.tag_q[4].valid ||
      u_lutgen.tag_q[5].valid || u_lutgen.lut_write_q || (u_lutgen.fetch_q[0] != '0) ||
      (u_lutgen.fetch_q[1] != '0) || (u_lutgen.fetch_q[2] != '0);

  busy_when_started :
  assert property (@(posedge clk) !u_phase_chk.check || (state == 4'd0) || u_phase_chk.owner_q);

  idle_after_answer :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.owner_q || (state != 4'd0) ||
      phase.reject || phase.abort_ack || phase.swapped);

  pipeline_in_run :
  assert property (@(posedge clk) !u_phase_chk.check || !pipeline_busy || running);

  ram_in_run_or_copy :
  assert property (@(posedge clk) !u_phase_chk.check || !u_lutgen.ram_enable_q || running ||
      (state inside {4'd8, 4'd9}));

  granted_in_swap :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_phase_chk.granted_q == ((state inside {4'd7, 4'd8, 4'd9}) || phase.swapped)));

  copy_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 4'd8) ||
      (32'(u_lutgen.copy_index_q) < 4 * 2 * MEM_DEPTH));

  request_in_swap :
  assert property (@(posedge clk) !u_phase_chk.check || (u_lutgen.swap_req_q == (state == 4'd7)));

  done_before_grant :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.done_seen_q ||
      (state == 4'd6) || (phase.abort_ack && (state == 4'd0)));

  answers_leave :
  assert property (@(posedge clk) !u_phase_chk.check ||
      !(phase.reject || phase.abort_ack || phase.swapped) || (state == 4'd0));

  abort_wait_short :
  assert property (@(posedge clk) !u_phase_chk.check || (u_phase_chk.abort_wait_q <= 7'd1));

endmodule
