module hmp_gram_fv #(
    parameter int unsigned MEM_DEPTH   = 2,
    parameter int unsigned CAPTURE_LEN = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input hmp_pkg::phase_e cfg_phase,
    input logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_first,
    input logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_last,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] ref_rdata,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] obs_rdata,

    // clients of the array and of the Gram RAM, and the windows
    input logic [2:0] client_enable,
    input logic [1:0] client_ram_enable,
    input logic [1:0] client_ram_write,
    input logic [1:0] window_req,
    input logic [1:0] window_write,
    input logic [1:0][hmp_pkg::GRAM_ADDR_WIDTH-1:0] client_ram_addr,
    input logic [1:0][hmp_pkg::GRAM_DATA_WIDTH-1:0] client_ram_wdata,
    input logic [1:0][hmp_pkg::WIN_ADDR_WIDTH-1:0] window_addr,
    input logic [1:0][31:0] window_wdata
);

  import hmp_pkg::*;

  `include "hmp_gram_hookup.svh"

  assign phase.start = start;
  assign phase.abort = abort;
  assign phase.grant = 1'b0;
  assign cfg.phase = cfg_phase;
  assign cfg.n_first = n_first;
  assign cfg.n_last = n_last;
  assign ref_ram.rdata = ref_rdata;
  assign obs_ram.rdata = obs_rdata;

  // Client operands are data. They are left undriven, and no property depends on them.
  assign align_mac.enable = client_enable[0];
  assign solve_mac.enable = client_enable[1];
  assign lutgen_mac.enable = client_enable[2];
  assign solve_ram.enable = client_ram_enable[0];
  assign solve_ram.write = client_ram_write[0];
  assign lutgen_ram.enable = client_ram_enable[1];
  assign lutgen_ram.write = client_ram_write[1];
  assign solve_ram.addr = client_ram_addr[0];
  assign solve_ram.wdata = client_ram_wdata[0];
  assign lutgen_ram.addr = client_ram_addr[1];
  assign lutgen_ram.wdata = client_ram_wdata[1];
  assign gram_win.addr = window_addr[0];
  assign gram_win.wdata = window_wdata[0];
  assign coef_win.addr = window_addr[1];
  assign coef_win.wdata = window_wdata[1];
  assign gram_win.req = window_req[0];
  assign gram_win.write = window_write[0];
  assign coef_win.req = window_req[1];
  assign coef_win.write = window_write[1];

  // the gram unit's own array issues, result writes and capture reads
  logic own_ram_write;

  assign own_ram_write = u_gram.write_enable || (u_gram.state_q == 3'd4);

  // The accumulation runs one peak pass, the scale, every accumulation pass and the drain. A
  // pass is its words and its padding, two cycles a word, and is counted at the longest that any
  // n_first and n_last give. The peak pass runs even when n_last is below n_first, and then
  // streams every capture word and the longest padding.
  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;
  localparam int unsigned DIAG_SUBS = 7;
  localparam int unsigned BLOCK_SUBS = 4;
  localparam int unsigned PASSES = DIAG_SUBS * BRANCHES / 2 +
      BLOCK_SUBS * BRANCHES * (BRANCHES - 1) / 2;
  localparam int unsigned WORD_COUNT = 1 << CAP_ADDR_WIDTH;
  localparam int unsigned MIN_PASS_WORDS = 11;
  localparam int unsigned PASS_CYCLES = 2 * (WORD_COUNT + 1);
  localparam int unsigned PEAK_CYCLES = 2 * (WORD_COUNT + MIN_PASS_WORDS);
  localparam int unsigned STAGES = 24 + MAC_LATENCY;
  localparam int unsigned PEAK_DRAIN = STAGES - 3;
  localparam int unsigned ACCUM_DRAIN = PEAK_DRAIN + MAC_LANES - 1;
  localparam int unsigned SCALE_CYCLES = 10;
  localparam int unsigned ACCUM_FIRST = 1 + PEAK_CYCLES + PEAK_DRAIN + 1 + SCALE_CYCLES;
  localparam int unsigned GRAM_CYCLES = ACCUM_FIRST + PASSES * PASS_CYCLES + ACCUM_DRAIN + 2;

  // The unit leaves reset one cycle after rst_n rises, from its reset leaves, so its
  // environment and checks follow that reset. The start value keeps a first reset from
  // counting before the leaves have taken it.
  logic unit_rst_n = 1'b1;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  hmp_phase_fv_chk #(
      .USES(4),
      .ANSWER_LIMIT(GRAM_CYCLES)
  ) u_phase_chk (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .phase(phase),
      .idle (u_gram.state_q == 3'd0),
      .uses ({u_gram.issue, own_ram_write, ref_ram.enable, obs_ram.enable})
  );

  // The sequencer holds the accumulation phase while the unit owns it, as its proof shows.
  always_comb begin
    if (u_phase_chk.check && u_phase_chk.owner) begin
      assume (cfg_phase == PHASE_ACCUM);
    end
  end

  // The array and the Gram RAM take exactly one client, the one of the running phase.
  logic [3:0] array_client;
  logic [3:0] ram_client;

  assign array_client = {
    (cfg_phase == PHASE_ALIGN) && client_enable[0],
    (cfg_phase == PHASE_SOLVE) && client_enable[1],
    (cfg_phase inside {PHASE_BUILD, PHASE_SWAP}) && client_enable[2],
    (cfg_phase == PHASE_ACCUM) && u_gram.issue
  };
  assign ram_client = {
    (cfg_phase == PHASE_SOLVE) && client_ram_enable[0],
    (cfg_phase inside {PHASE_BUILD, PHASE_SWAP}) && client_ram_enable[1],
    (cfg_phase == PHASE_ACCUM) && own_ram_write,
    (cfg_phase == PHASE_IDLE) && u_gram.ram_enable != '0
  };

  array_single_owner :
  assert property (@(posedge clk) !u_phase_chk.check || ((array_client & (array_client - 1'b1)) == '0));

  array_follows_client :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_gram.array_bus.enable == (array_client != '0)));

  ram_single_owner :
  assert property (@(posedge clk) !u_phase_chk.check || ((ram_client & (ram_client - 1'b1)) == '0));

  ram_follows_client :
  assert property (@(posedge clk) !u_phase_chk.check ||
      ((u_gram.ram_enable != '0) == ((ram_client != '0) ||
       ((cfg_phase == PHASE_IDLE) && (u_gram.ram_enable != '0)))));

  // induction helpers
  logic [2:0] state;

  assign state = u_gram.state_q;

  stream_only_in_passes :
  assert property (@(posedge clk) !u_phase_chk.check || !(state inside {3'd0, 3'd2, 3'd4, 3'd5}) ||
      !u_gram.stream_busy);

  abort_seen_acked :
  assert property (@(posedge clk) !u_phase_chk.check || !u_gram.abort_seen_q ||
      (u_phase_chk.abort_wait_q == '0));

  // the pass schedule against the cycles since the start, with each drain at its longest
  logic active;
  logic drain_wait;
  logic [15:0] stall_q;
  logic [31:0] span;
  logic [31:0] position;
  logic [31:0] pass_index;
  logic [31:0] branch_a;
  logic [31:0] branch_b;
  logic [31:0] schedule;

  assign active = u_gram.u_sched.active_q;
  assign drain_wait = (state inside {3'd1, 3'd3}) && !active;
  assign branch_a = 32'(u_gram.u_sched.branch_a_q);
  assign branch_b = 32'(u_gram.u_sched.branch_b_q);
  assign span = 32'(CAP_ADDR_WIDTH'(u_gram.u_sched.word_last_q - u_gram.u_sched.word_first_q)) + 1;

  always_comb begin
    if (u_gram.u_sched.padding_q) begin
      position = 2 * (span + 32'(u_gram.u_sched.pad_words_q) - 1 - 32'(u_gram.u_sched.pad_left_q)) +
          32'(u_gram.u_sched.half_q);
    end else begin
      position = 2 * 32'(CAP_ADDR_WIDTH'(u_gram.u_sched.word_q - u_gram.u_sched.word_first_q)) +
          32'(u_gram.u_sched.half_q);
    end
    if (u_gram.u_sched.kind_q == 1'b0) begin
      pass_index = DIAG_SUBS * (branch_a / 2) + 32'(u_gram.u_sched.sub_q);
    end else begin
      pass_index = DIAG_SUBS * BRANCHES / 2 + BLOCK_SUBS * (branch_a * BRANCHES -
          branch_a * (branch_a + 1) / 2 + branch_b - branch_a - 1) + 32'(u_gram.u_sched.sub_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n || !drain_wait) begin
      stall_q <= '0;
    end else begin
      stall_q <= stall_q + 1'b1;
    end
  end

  always_comb begin
    case (state)
      3'd1: schedule = 1 + (active ? position : PEAK_CYCLES + 32'(stall_q));
      3'd2: schedule = 1 + PEAK_CYCLES + PEAK_DRAIN + 1 + 32'(u_gram.scale_count_q);
      3'd3:
      schedule = ACCUM_FIRST + (active ? pass_index * PASS_CYCLES + position :
          PASSES * PASS_CYCLES + 32'(stall_q));
      3'd4: schedule = ACCUM_FIRST + 32'(u_gram.zero_addr_q);
      3'd5: schedule = GRAM_CYCLES - 1;
      default: schedule = 0;
    endcase
  end

  on_schedule :
  assert property (@(posedge clk) !u_phase_chk.check || (state == 3'd0) ||
      (u_phase_chk.waiting_q && (32'(u_phase_chk.answer_wait_q) <= schedule)));

  answer_when_idle :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.waiting_q ||
      (state != 3'd0) || phase.done || phase.abort_ack);

  drain_in_time :
  assert property (@(posedge clk) !u_phase_chk.check || !drain_wait ||
      (32'(stall_q) <= ((state == 3'd1) ? PEAK_DRAIN : ACCUM_DRAIN)));

  // induction helpers for the stream and the pass order
  state_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state <= 3'd5));

  scale_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 3'd2) ||
      (32'(u_gram.scale_count_q) < SCALE_CYCLES));

  zero_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 3'd4) ||
      (32'(u_gram.zero_addr_q) < GRAM_VEC_BASE));

  kind_of_stream :
  assert property (@(posedge clk) !u_phase_chk.check || !active ||
      ((state == 3'd1) && !u_gram.u_sched.accumulate_q) ||
      ((state == 3'd3) && u_gram.u_sched.accumulate_q));

  pass_order_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || ((u_gram.u_sched.kind_q == 1'b0) ?
      ((branch_a % 2 == 0) && (branch_b == branch_a + 1) && (branch_b < BRANCHES) &&
       (32'(u_gram.u_sched.sub_q) < DIAG_SUBS)) :
      ((branch_a < branch_b) && (branch_b < BRANCHES) &&
       (32'(u_gram.u_sched.sub_q) < BLOCK_SUBS))));

  first_pass_in_peak :
  assert property (@(posedge clk) !u_phase_chk.check || (state != 3'd1) || (pass_index == 0));

  padding_in_range :
  assert property (@(posedge clk) !u_phase_chk.check || !active ||
      ((u_gram.u_sched.pad_words_q != '0) && (32'(u_gram.u_sched.pad_words_q) <= MIN_PASS_WORDS) &&
       ((u_gram.u_sched.pad_words_q == 4'd1) ||
        (32'(u_gram.u_sched.pad_words_q) + span == MIN_PASS_WORDS) ||
        (!u_gram.u_sched.accumulate_q &&
         (32'(u_gram.u_sched.pad_words_q) + span == MIN_PASS_WORDS + WORD_COUNT))) &&
       (!u_gram.u_sched.padding_q ||
        ((u_gram.u_sched.pad_left_q < u_gram.u_sched.pad_words_q) &&
         (u_gram.u_sched.word_q == u_gram.u_sched.word_last_q)))));

  word_in_window :
  assert property (@(posedge clk) !u_phase_chk.check || !active ||
      (CAP_ADDR_WIDTH'(u_gram.u_sched.word_q - u_gram.u_sched.word_first_q) <=
       CAP_ADDR_WIDTH'(u_gram.u_sched.word_last_q - u_gram.u_sched.word_first_q)));

  // accumulation passes run only over a window of at least one row, which never wraps
  rows_in_accum :
  assert property (@(posedge clk) !u_phase_chk.check || !active || !u_gram.u_sched.accumulate_q ||
      ((32'(u_gram.u_sched.last_q) >= 32'(u_gram.u_sched.first_q) + MEM_DEPTH) &&
       (u_gram.u_sched.word_first_q == u_gram.u_sched.first_q[CAP_ADDR_WIDTH:1]) &&
       (u_gram.u_sched.word_last_q == u_gram.u_sched.last_q[CAP_ADDR_WIDTH:1])));

  // a drain starts after at least one padding word, and each cycle clears one more stage
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_drain
    drain_stage_clear :
    assert property (@(posedge clk) !u_phase_chk.check || !drain_wait ||
        (stage > 32'(stall_q) + 2) || !u_gram.u_sched.u_stage_probe.stage_busy[stage]);
  end

  // the row, clear and last flags of a stage come only from accumulation passes
  rows_only_in_accum :
  assert property (@(posedge clk) !u_phase_chk.check || (state == 3'd3) ||
      (u_gram.u_sched.u_stage_probe.stage_row == '0));

  write_out_in_accum :
  assert property (@(posedge clk) !u_phase_chk.check || !u_gram.write_active_q ||
      ((state == 3'd3) && (u_gram.write_lane_q != '0)));

  write_out_in_time :
  assert property (@(posedge clk) !u_phase_chk.check || !drain_wait || !u_gram.write_active_q ||
      (32'(stall_q) <= PEAK_DRAIN - 1 + 32'(u_gram.write_lane_q)));

endmodule
