module hmp_gram_chk
  import hmp_pkg::*;
#(
    parameter int unsigned MEM_DEPTH   = 4,
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,

    // phase handshake
    input logic start,
    input logic done,
    input logic reject,
    input logic abort,
    input logic abort_ack,
    input phase_e phase,
    input logic [CAP_ADDR_WIDTH:0] n_first,
    input logic [CAP_ADDR_WIDTH:0] n_last,
    input logic vec_init,

    // own use of the shared resources
    input logic issue,
    input logic issue_clear,
    input logic write_start,
    input logic capture_read,
    input logic [CAP_ADDR_WIDTH-1:0] obs_addr,
    input logic obs_enable,
    input logic [CAP_ADDR_WIDTH-1:0] ref_addr,
    input logic ref_enable,
    input logic accumulation_write,
    input logic init_write,
    input logic window_access,
    input logic [GRAM_ADDR_WIDTH-1:0] ram_addr,

    // array operand select, registered from the owner
    input logic array_enable,
    input logic [3:0] owner_select,
    input logic [3:0] op_select,
    input logic [MAC_LANES-1:0][3:0] lane_select,

    // windows
    input logic gram_req,
    input logic gram_ack,
    input logic coef_req,
    input logic coef_ack,

    // product operands of the basis and their kept copies
    input logic signed [SAMPLE_WIDTH:0] operand_re[MAC_LANES/2],
    input logic signed [SAMPLE_WIDTH:0] operand_im[MAC_LANES/2],
    input logic signed [SAMPLE_WIDTH:0] operand_re_copy[MAC_LANES/2],
    input logic signed [SAMPLE_WIDTH:0] operand_im_copy[MAC_LANES/2],
    input logic [BASIS_WIDTH-2:0] rho_delay[MAC_LANES][MEM_DEPTH+1],
    input logic [BASIS_WIDTH-2:0] rho_copy[MAC_LANES]
);

  localparam int unsigned ABORT_LIMIT = 64;
  localparam int unsigned WINDOW_LIMIT = 8;
  localparam int unsigned VECTOR_WORDS = 96;

  // peak pass, scale and every accumulation pass at the longest window, with both drains
  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;
  localparam int unsigned PASSES = 7 * BRANCHES / 2 + 4 * BRANCHES * (BRANCHES - 1) / 2;
  localparam int unsigned WORD_COUNT = 1 << CAP_ADDR_WIDTH;
  localparam int unsigned GRAM_CYCLES = 2 * (WORD_COUNT + 11) + PASSES * 2 * (WORD_COUNT + 1) +
      59 + 2 * MAC_LATENCY;

  logic active_q;
  logic [7:0] abort_wait_q;
  logic [19:0] answer_wait_q;
  logic [3:0] window_wait_q;
  logic [CAP_ADDR_WIDTH+1:0] rows_q;
  logic [CAP_ADDR_WIDTH+1:0] rows_expected;
  logic [CAP_ADDR_WIDTH+1:0] rows_last_q;
  logic counting_q;

  // a phase runs from its start until done or the abort acknowledge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      abort_wait_q <= '0;
      window_wait_q <= '0;
    end else begin
      if (done || abort_ack) begin
        active_q <= 1'b0;
      end else if (start) begin
        active_q <= 1'b1;
      end
      abort_wait_q <= (abort && !abort_ack) ? abort_wait_q + 8'd1 : '0;
      window_wait_q <= ((gram_req || coef_req) && !(gram_ack || coef_ack)) ? window_wait_q + 4'd1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_wait_q <= '0;
    end else if (start) begin
      answer_wait_q <= 20'd1;
    end else if (active_q && !(done || abort_ack)) begin
      answer_wait_q <= (answer_wait_q == '1) ? answer_wait_q : answer_wait_q + 1'b1;
    end else begin
      answer_wait_q <= '0;
    end
  end

  answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> 32'(answer_wait_q) <= GRAM_CYCLES);
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  abort_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ack |=> !abort_ack);
  done_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active_q && !abort_ack);
  no_reject :
  assert property (@(posedge clk) disable iff (!rst_n) !reject);
  abort_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) abort_ack |-> abort);
  abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) abort_wait_q < 8'(ABORT_LIMIT));
  idle_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_ack && active_q |=> !issue && !obs_enable && !ref_enable && !accumulation_write);

  // settings from the sequencer and alignment
  no_start_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !vec_init);
  valid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (n_first <= n_last) && (32'(n_last) < CAPTURE_LEN));
  // The vector reset flag is set by a reset leaf, so it rises in the first cycle after the
  // leaf's reset and in no other.
  init_once :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(vec_init) |-> $past(!rst_n));

  // resources are used only in the owning phase
  issue_in_accum :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> phase == PHASE_ACCUM);
  capture_in_accum :
  assert property (@(posedge clk) disable iff (!rst_n) capture_read |-> phase == PHASE_ACCUM);
  write_in_accum :
  assert property (@(posedge clk) disable iff (!rst_n) accumulation_write |-> phase == PHASE_ACCUM);
  ram_idle_users :
  assert property (@(posedge clk) disable iff (!rst_n)
      (init_write || window_access) |-> phase == PHASE_IDLE && !(init_write && window_access));

  // accumulation writes stay below the coefficient vectors, the reset writes within them
  accumulation_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      accumulation_write |-> 32'(ram_addr) < GRAM_VEC_BASE);
  init_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_write |-> (32'(ram_addr) >= GRAM_VEC_BASE) && (32'(ram_addr) < GRAM_VEC_BASE + VECTOR_WORDS));

  // capture reads stay within the words of the aligned range
  obs_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_enable |-> (obs_addr >= n_first[CAP_ADDR_WIDTH:1]) && (obs_addr <= n_last[CAP_ADDR_WIDTH:1]));
  ref_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_enable |-> (ref_addr >= n_first[CAP_ADDR_WIDTH:1]) && (ref_addr <= n_last[CAP_ADDR_WIDTH:1]));

  // every pass issues exactly the rows n_first + M to n_last
  assign rows_expected = (CAP_ADDR_WIDTH + 2)'(n_last) + (CAP_ADDR_WIDTH + 2)'(1) - (CAP_ADDR_WIDTH + 2)'(n_first)
      - (CAP_ADDR_WIDTH + 2)'(MEM_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || (abort_ack && active_q)) begin
      rows_q <= '0;
      counting_q <= 1'b0;
      rows_last_q <= '0;
    end else if (issue) begin
      rows_q <= issue_clear ? (CAP_ADDR_WIDTH + 2)'(1) : rows_q + (CAP_ADDR_WIDTH + 2)'(1);
      counting_q <= 1'b1;
    end else if (counting_q) begin
      rows_last_q <= rows_q;
    end
  end

  clear_first :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !counting_q |-> issue_clear);
  rows_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n) write_start |-> rows_last_q == rows_expected);

  // windows answer within their limit
  window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) window_wait_q <= 4'(WINDOW_LIMIT));
  gram_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) gram_ack |-> gram_req);
  coef_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) coef_ack |-> coef_req);

  // An issue finds the operand select at the owner of its own cycle, which holds while no
  // client issues in the first cycle of its phase. The select is and-ored, so it is one-hot.
  select_of_issue :
  assert property (@(posedge clk) disable iff (!rst_n) array_enable |-> op_select == owner_select);
  select_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(op_select));

  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_lane
    lane_select_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n) lane_select[lane] == op_select);
  end

  // every kept copy equals the register it was split from
  for (genvar pair = 0; pair < MAC_LANES / 2; pair++) begin : g_pair
    operand_re_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n) operand_re_copy[pair] == operand_re[pair]);
    operand_im_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n) operand_im_copy[pair] == operand_im[pair]);
  end

  for (genvar slot = 0; slot < MAC_LANES; slot++) begin : g_slot
    rho_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n) rho_copy[slot] == rho_delay[slot][0]);
  end

endmodule

bind hmp_gram hmp_gram_chk #(
    .MEM_DEPTH  (MEM_DEPTH),
    .CAPTURE_LEN(CAPTURE_LEN)
) u_gram_chk (
    .clk(clk),
    .rst_n(rst_n && control_rst_n),
    .start(phase.start),
    .done(phase.done),
    .reject(phase.reject),
    .abort(phase.abort),
    .abort_ack(phase.abort_ack),
    .phase(cfg.phase),
    .n_first(cfg.n_first),
    .n_last(cfg.n_last),
    .vec_init(cfg.vec_init),
    .issue(issue),
    .issue_clear(issue_clear),
    .write_start(write_start),
    .capture_read(obs_ram.enable || ref_ram.enable),
    .obs_addr(obs_ram.addr),
    .obs_enable(obs_ram.enable),
    .ref_addr(ref_ram.addr),
    .ref_enable(ref_ram.enable),
    .accumulation_write((state_q == STATE_ZERO) || write_enable),
    .init_write(init_write),
    .window_access(window_store_q || (window_take && window_read && (cfg.phase == PHASE_IDLE))),
    .ram_addr(ram_addr),
    .array_enable(array_bus.enable),
    .owner_select(owner_select),
    .op_select(op_select),
    .lane_select(lane_select),
    .gram_req(gram_win.req),
    .gram_ack(gram_win.ack),
    .coef_req(coef_win.req),
    .coef_ack(coef_win.ack),
    .operand_re(u_basis.operand_re_q),
    .operand_im(u_basis.operand_im_q),
    .operand_re_copy(u_basis.operand_re_copy_q),
    .operand_im_copy(u_basis.operand_im_copy_q),
    .rho_delay(u_basis.rho_delay_q),
    .rho_copy(u_basis.rho_copy_q)
);
