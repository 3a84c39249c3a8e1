module hmp_dpd_act_chk #(
    parameter int unsigned MEM_DEPTH = 4,
    parameter int unsigned LUT_ENTRIES = 32,
    parameter int unsigned READ_TO_OUT = 5,
    parameter int unsigned OPERAND_WIDTH = 50,
    parameter int unsigned WEIGHT_WIDTH = 5
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_mark,
    input logic out_valid,
    input logic out_mark,
    input logic ref_valid,
    input logic ref_mark,
    input logic read_valid,
    input logic lut_write,
    input logic build_write,
    input logic build_mark_stale,
    input logic build_pass,
    input logic build_swap_req,
    input logic swap_req,
    input logic swap_ack,
    input logic swap_mark,
    input logic commit_done,
    input logic stale,
    input logic active_valid,
    input logic [hmp_pkg::LANES-1:0] saturated,
    input logic win_req,
    input logic win_write,
    input logic [hmp_pkg::WIN_ADDR_WIDTH-1:0] win_addr,
    input logic win_ack,
    input logic win_err,
    input logic [OPERAND_WIDTH-1:0] x_window[MEM_DEPTH+1],
    input logic [OPERAND_WIDTH-1:0] x_term[hmp_pkg::LANES][MEM_DEPTH],
    input logic weight_valid,
    input logic [WEIGHT_WIDTH-1:0] weight[hmp_pkg::LANES][2*MEM_DEPTH][2]
);

  localparam int unsigned LATENCY = hmp_pkg::ACT_LATENCY;
  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;
  localparam int unsigned ENTRY_WIDTH = 6;
  localparam int unsigned ENTRY_INDEX_WIDTH = $clog2(LUT_ENTRIES);
  localparam int unsigned BRANCH_INDEX_WIDTH = $clog2(BRANCHES);

  logic [LATENCY-1:0] valid_history;
  logic [LATENCY-1:0] mark_history;
  logic [READ_TO_OUT-1:0] first_history;
  logic swap_pending;
  logic first_read;
  logic [1:0] req_wait;
  logic [BRANCHES-1:0][LUT_ENTRIES-1:0] seen;
  logic all_seen;
  logic win_in_range;

  // first read after a copy, made in the copy cycle or later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
    end else begin
      swap_pending <= (swap_pending || swap_ack) && !read_valid;
    end
  end

  assign first_read = read_valid && (swap_pending || swap_ack);

  // own delay lines of the input and of the first new read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history  <= '0;
      first_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], in_valid};
      mark_history  <= {mark_history[LATENCY-2:0], in_valid && in_mark};
      first_history <= {first_history[READ_TO_OUT-2:0], first_read};
    end
  end

  // window requests waiting for an answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wait <= '0;
    end else if (win_req && !win_ack) begin
      req_wait <= req_wait + 1'b1;
    end else begin
      req_wait <= '0;
    end
  end

  // entries written since the shadow bank last became stale, all of them after a passing build
  always_ff @(posedge clk) begin
    if (!rst_n || build_mark_stale) begin
      seen <= '0;
    end else if (build_pass) begin
      seen <= '1;
    end else if (win_req && win_write && win_ack && !win_err) begin
      seen[win_addr[ENTRY_WIDTH+:BRANCH_INDEX_WIDTH]][win_addr[ENTRY_INDEX_WIDTH-1:0]] <= 1'b1;
    end
  end

  assign all_seen = &seen;

  assign win_in_range = (32'(win_addr[hmp_pkg::WIN_ADDR_WIDTH-1:ENTRY_WIDTH]) < BRANCHES) &&
      (32'(win_addr[ENTRY_WIDTH-1:0]) < LUT_ENTRIES);

  // pairs and marks travel with a constant latency
  valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[LATENCY-1]);

  mark_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_mark) == mark_history[LATENCY-1]);

  ref_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_valid == out_valid) && (ref_mark == out_mark));

  commit_done_at_mark :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done == (out_valid && out_mark));

  events_with_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> !(swap_mark || (|saturated)));

  // swap handshake, copy and first new pair
  swap_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ack |-> (swap_req || build_swap_req));

  swap_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ack |=> !swap_ack);

  no_write_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ack |-> !(lut_write || build_write));

  // the register file refuses window writes and LUT_SWAP during a run or build
  build_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) build_write |-> !win_req);

  build_swap_alone :
  assert property (@(posedge clk) disable iff (!rst_n) build_swap_req |-> !swap_req);

  stale_on_mark :
  assert property (@(posedge clk) disable iff (!rst_n) build_mark_stale |=> stale);

  fresh_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) (build_pass && !build_mark_stale) |=> !stale);

  swap_mark_travels :
  assert property (@(posedge clk) disable iff (!rst_n) swap_mark == first_history[READ_TO_OUT-1]);

  active_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_ack |=> active_valid);

  active_only_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(active_valid) |-> $past(swap_ack));

  // lut window answers
  window_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) req_wait < 2'd2);

  window_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) win_ack |-> win_req);

  window_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) win_ack |=> !win_ack);

  window_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (win_ack && win_write) |-> (win_err == !win_in_range));

  window_read_refused :
  assert property (@(posedge clk) disable iff (!rst_n) (win_ack && !win_write) |-> win_err);

  // write tracking
  stale_after_reset :
  assert property (@(posedge clk) (rst_n && $past(!rst_n)) |-> stale);

  stale_low_when_written :
  assert property (@(posedge clk) disable iff (!rst_n) !stale |-> all_seen);

  stale_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      all_seen && !build_mark_stale
  ) |-> !stale);

  // every product term reads a copy that equals its window position
  for (genvar lane = 0; lane < hmp_pkg::LANES; lane++) begin : g_copy_lane
    for (genvar m = 0; m < MEM_DEPTH; m++) begin : g_copy_term
      x_copy_equal :
      assert property (@(posedge clk) disable iff (!rst_n) x_term[lane][m] == x_window[1-lane+m]);
    end
  end

  // the interpolation takes the two top weight bits as an and-or, so they are never set together
  for (genvar lane = 0; lane < hmp_pkg::LANES; lane++) begin : g_weight_lane
    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_weight_branch
      for (genvar component = 0; component < 2; component++) begin : g_weight_component
        weight_top_bits :
        assert property (@(posedge clk) disable iff (!rst_n)
            weight_valid |-> !(&weight[lane][branch][component][WEIGHT_WIDTH-1-:2]));
      end
    end
  end

endmodule

bind hmp_dpd_act hmp_dpd_act_chk #(
    .MEM_DEPTH(MEM_DEPTH),
    .LUT_ENTRIES(LUT_ENTRIES),
    .READ_TO_OUT(STAGE_OUT - STAGE_INDEX),
    .OPERAND_WIDTH($bits(x_operand_t)),
    .WEIGHT_WIDTH(WEIGHT_WIDTH)
) u_dpd_act_chk (
    .clk(clk),
    .rst_n(rst_n && control_rst_n),
    .in_valid(in.valid),
    .in_mark(in.mark),
    .out_valid(out.valid),
    .out_mark(out.mark),
    .ref_valid(ref_out.valid),
    .ref_mark(ref_out.mark),
    .read_valid(ctrl_q[STAGE_INDEX].valid),
    .lut_write(lut_write),
    .build_write(build_write),
    .build_mark_stale(lut_build.mark_stale),
    .build_pass(lut_build.build_pass),
    .build_swap_req(lut_build.swap_req),
    .swap_req(cfg.swap_req),
    .swap_ack(cfg.swap_ack),
    .swap_mark(cfg.swap_mark),
    .commit_done(cfg.commit_done),
    .stale(cfg.stale),
    .active_valid(cfg.active_valid),
    .saturated(cfg.saturated),
    .win_req(lut_win.req),
    .win_write(lut_win.write),
    .win_addr(lut_win.addr),
    .win_ack(lut_win.ack),
    .win_err(lut_win.err),
    .x_window(x_window),
    .x_term(x_term_q),
    .weight_valid(ctrl_q[STAGE_READ].valid),
    .weight(weight_read_q)
);
