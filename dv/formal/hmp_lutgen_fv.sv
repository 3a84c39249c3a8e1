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

  `include "hmp_adapt_fv_client.svh"

  // gram ram and lut ports
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) gram_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_lut_if lut (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.grant = grant;
  assign cfg.adapt_busy = adapt_busy;
  assign cfg.gain_bound = gain_bound;
  assign cfg.peak = peak;
  assign gram_ram.rdata = ram_rdata;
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

  // The build runs a fixed schedule: setup, five rounds of eight clocks for every group of
  // points, the drain and the decision.
  localparam int unsigned BRANCH_SLOTS = (MEM_DEPTH > 2) ? 8 : 4;
  localparam int unsigned GROUPS = LUT_ENTRIES * BRANCH_SLOTS / 8;
  localparam int unsigned ROUNDS = 5;
  localparam int unsigned RUN_CYCLES = 8 * ROUNDS * GROUPS;
  localparam int unsigned DRAIN_CYCLES = 2 * hmp_pkg::MAC_LATENCY + 4;
  localparam int unsigned DRAIN_END = 2 + RUN_CYCLES + DRAIN_CYCLES;
  localparam int unsigned BUILD_CYCLES = DRAIN_END + 1;

  // The leaves are copies of one register, and only their arbitrary values before the first
  // clock can differ, so they are assumed equal. The checks follow the leaves, because the unit
  // leaves reset one cycle after its rst_n rises.
  always_comb begin
    assume ((&u_lutgen.leaf_rst_n) || !(|u_lutgen.leaf_rst_n));
  end

  hmp_phase_fv_chk #(
      .USES(4),
      .HAS_GRANT(1'b1),
      .ANSWER_LIMIT(BUILD_CYCLES)
  ) u_phase_chk (
      .clk  (clk),
      .rst_n(u_lutgen.sequence_rst_n),
      .phase(phase),
      .idle (u_lutgen.state_q == 4'd0),
      .uses ({mac.enable, gram_ram.enable, lut.write, lut.swap_req})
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
    if (!u_lutgen.sequence_rst_n) begin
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

  // induction helpers, the build's states: IDLE, SETUP, RUN, DRAIN, DECIDE, WAIT_GRANT, SWAP,
  // COPY and SWAPPED
  logic [3:0] state;
  logic running;
  logic pipeline_busy;
  logic stray_read;

  assign state   = u_lutgen.state_q;
  assign running = state inside {4'd2, 4'd3};
  logic [hmp_pkg::MAC_LATENCY+2:0] tag_valid;
  logic [hmp_pkg::MAC_LATENCY-1:0] check_busy;

  always_comb begin
    for (int stage = 0; stage < hmp_pkg::MAC_LATENCY + 3; stage++) begin
      tag_valid[stage] = u_lutgen.tag_q[stage].valid;
    end
    for (int stage = 0; stage < hmp_pkg::MAC_LATENCY; stage++) begin
      check_busy[stage] = u_lutgen.check_q[stage] != 2'd0;
    end
  end

  assign pipeline_busy = (|tag_valid) || (|check_busy) || u_lutgen.lut_write_q ||
      (u_lutgen.square_kind_q != 2'd0);

  assign stray_read = u_lutgen.tag_q[0].read && !u_lutgen.tag_q[0].valid;

  pipeline_in_run :
  assert property (@(posedge clk) !u_phase_chk.check || !pipeline_busy || running);

  read_with_step :
  assert property (@(posedge clk) !u_phase_chk.check || !stray_read);

  ram_in_run_or_copy :
  assert property (@(posedge clk) !u_phase_chk.check || !u_lutgen.ram_enable_q || running ||
      (state inside {4'd7, 4'd8}));

  granted_in_swap :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_phase_chk.granted_q == ((state inside {4'd6, 4'd7, 4'd8}) || phase.swapped)));

  copy_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 4'd7) ||
      (32'(u_lutgen.copy_index_q) < 4 * 2 * MEM_DEPTH));

  request_in_swap :
  assert property (@(posedge clk) !u_phase_chk.check || (u_lutgen.swap_req_q == (state == 4'd6)));

  done_before_grant :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.done_seen_q ||
      (state == 4'd5) || (phase.abort_ack && (state == 4'd0)));

  // the build's schedule against the cycles since its start
  logic [15:0] schedule;

  always_comb begin
    case (state)
      4'd1: schedule = 16'd1;
      4'd2:
      schedule = 16'd2 + 16'd40 * 16'(u_lutgen.group_q) + 16'd8 * 16'(u_lutgen.round_q) +
          16'(u_lutgen.slot_q);
      4'd3: schedule = 16'(2 + RUN_CYCLES) + 16'(u_lutgen.drain_q);
      default: schedule = 16'(DRAIN_END);
    endcase
  end

  waiting_while_building :
  assert property (@(posedge clk) !u_phase_chk.check || !(state inside {4'd1, 4'd2, 4'd3, 4'd4}) ||
      (u_phase_chk.waiting_q && (u_phase_chk.answer_wait_q == schedule)));

  building_while_waiting :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.waiting_q ||
      (state inside {4'd1, 4'd2, 4'd3, 4'd4}) || phase.done || phase.reject ||
      phase.abort_ack);

  round_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 4'd2) ||
      ((32'(u_lutgen.group_q) < GROUPS) && (32'(u_lutgen.round_q) < ROUNDS)));

  drain_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 4'd3) ||
      (32'(u_lutgen.drain_q) < DRAIN_CYCLES));

  // In the drain a step is never older than the drain, so the last gain check ends before the
  // decision. The induction needs this because the pipeline is as long as the drain.
  for (genvar stage = 0; stage < hmp_pkg::MAC_LATENCY + 3; stage++) begin : g_tag_age
    tag_age_in_drain :
    assert property (@(posedge clk) !u_phase_chk.check || (state != 4'd3) ||
        !tag_valid[stage] || (32'(u_lutgen.drain_q) <= stage));
  end

  square_age_in_drain :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 4'd3) ||
      (u_lutgen.square_kind_q == 2'd0) || (32'(u_lutgen.drain_q) <= hmp_pkg::MAC_LATENCY + 3));

  for (genvar stage = 0; stage < hmp_pkg::MAC_LATENCY; stage++) begin : g_check_age
    check_age_in_drain :
    assert property (@(posedge clk) !u_phase_chk.check || (state != 4'd3) ||
        !check_busy[stage] || (32'(u_lutgen.drain_q) <= hmp_pkg::MAC_LATENCY + 4 + stage));
  end

endmodule
