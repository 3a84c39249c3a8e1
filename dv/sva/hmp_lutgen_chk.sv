module hmp_lutgen_chk #(
    parameter int unsigned MEM_DEPTH   = 4,
    parameter int unsigned LUT_ENTRIES = 32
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
    input logic grant,
    input logic swapped,
    input logic ram_enable,
    input logic ram_write,
    input logic [hmp_pkg::GRAM_ADDR_WIDTH-1:0] ram_addr,
    input logic mac_enable,
    input logic lut_write,
    input logic mark_stale,
    input logic build_pass,
    input logic swap_req,
    input logic swap_ack,
    input logic adapt_busy,
    input logic [hmp_pkg::SAMPLE_WIDTH-1:0] peak,
    input logic [hmp_pkg::SAMPLE_WIDTH-1:0] grid,
    input logic [hmp_pkg::SAMPLE_WIDTH-1:0] point_x
);

  import hmp_pkg::*;

  localparam int unsigned ABORT_LIMIT = 64;
  localparam int unsigned CUR_FIRST = GRAM_VEC_BASE + VEC_CUR * 32;
  localparam int unsigned COEFS = COEF_PER_BRANCH * 2 * MEM_DEPTH;
  // setup, five rounds of eight clocks for every group of points, drain and decision
  localparam int unsigned BRANCH_SLOTS = (MEM_DEPTH > 2) ? 8 : 4;
  localparam int unsigned BUILD_CYCLES = 5 * BRANCH_SLOTS * LUT_ENTRIES + 15;

  logic building;
  logic waiting;
  logic granted;
  logic acked;
  logic [$clog2(ABORT_LIMIT+1)-1:0] abort_wait;
  logic [15:0] answer_wait;
  logic current_write;
  logic [hmp_pkg::SAMPLE_WIDTH+1:0] hold;
  logic [hmp_pkg::SAMPLE_WIDTH+1:0] expected_x;

  assign current_write = ram_enable && ram_write && (32'(ram_addr) >= CUR_FIRST) &&
      (32'(ram_addr) < CUR_FIRST + COEFS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      building <= 1'b0;
      waiting <= 1'b0;
      granted <= 1'b0;
      acked <= 1'b0;
      abort_wait <= '0;
    end else begin
      if (done || reject || abort_ack) begin
        building <= 1'b0;
      end
      if (start) begin
        building <= 1'b1;
        acked <= 1'b0;
      end
      if (done) begin
        waiting <= 1'b1;
      end
      if (grant && waiting) begin
        waiting <= 1'b0;
        granted <= 1'b1;
      end
      if (abort_ack) begin
        waiting <= 1'b0;
      end
      if (swap_ack && swap_req) begin
        acked <= 1'b1;
      end
      if (swapped) begin
        granted <= 1'b0;
      end
      abort_wait <= (abort && !abort_ack) ? abort_wait + 1'b1 : '0;
    end
  end

  // hold point H = R + floor(R m), the margin m in eighths
  always_ff @(posedge clk) begin
    hold <= (SAMPLE_WIDTH + 2)'(peak) +
        (SAMPLE_WIDTH + 2)'(((SAMPLE_WIDTH + 4)'(peak) * LUT_HOLD_MARGIN_EIGHTHS) >> 3);
  end

  assign expected_x = ((SAMPLE_WIDTH + 2)'(grid) > hold) ? hold : (SAMPLE_WIDTH + 2)'(grid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_wait <= '0;
    end else if (start) begin
      answer_wait <= 16'd1;
    end else if (building && !(done || reject || abort_ack)) begin
      answer_wait <= (answer_wait == '1) ? answer_wait : answer_wait + 1'b1;
    end else begin
      answer_wait <= '0;
    end
  end

  // Answers are single pulses. An abort that meets an answer is still acknowledged in the next
  // cycle, because the sequencer discards that answer and waits for the acknowledge.
  answer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done || reject || abort_ack || swapped) |=> !(done || reject || swapped) &&
      (!abort_ack || $past(abort && (done || reject))));

  one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({done, reject, abort_ack}));

  answer_while_building :
  assert property (@(posedge clk) disable iff (!rst_n) (done || reject) |-> building);

  reject_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject |-> (reason == REJECT_GAIN_BOUND) || (reason == REJECT_LUT_OVERFLOW));

  abort_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(abort_wait) < ABORT_LIMIT);

  answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) building |-> 32'(answer_wait) <= BUILD_CYCLES);

  quiet_at_abort_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_ack |-> !(ram_enable || mac_enable || lut_write || swap_req));

  // outcome of the build
  pass_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) done == build_pass);

  stale_on_reject :
  assert property (@(posedge clk) disable iff (!rst_n) reject |-> mark_stale);

  stale_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (abort_ack && (building || waiting)) |-> mark_stale);

  // swap only after the grant, held until acknowledged, copy only after the acknowledge
  swap_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> granted);

  swap_held :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_req && !swap_ack) |=> swap_req);

  swap_drops :
  assert property (@(posedge clk) disable iff (!rst_n) (swap_req && swap_ack) |=> !swap_req);

  copy_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) current_write |-> acked);

  swapped_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) swapped |-> acked && granted);

  // ram, array and shadow writes in the own phases only
  ram_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_enable |-> phase inside {PHASE_BUILD, PHASE_SWAP});

  mac_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) mac_enable |-> phase == PHASE_BUILD);

  write_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) lut_write |-> phase == PHASE_BUILD);

  write_while_building :
  assert property (@(posedge clk) disable iff (!rst_n) lut_write |-> building);

  // a run evaluates at min(i S, H), a firmware build on the grid
  point_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_busy |-> (SAMPLE_WIDTH + 2)'(point_x) == expected_x);

  point_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n) !adapt_busy |-> point_x == grid);

endmodule

bind hmp_lutgen hmp_lutgen_chk #(
    .MEM_DEPTH  (MEM_DEPTH),
    .LUT_ENTRIES(LUT_ENTRIES)
) u_lutgen_chk (
    .clk(clk),
    .rst_n(rst_n && sequence_rst_n),
    .phase(cfg.phase),
    .start(phase.start),
    .done(phase.done),
    .reject(phase.reject),
    .reason(phase.reason),
    .abort(phase.abort),
    .abort_ack(phase.abort_ack),
    .grant(phase.grant),
    .swapped(phase.swapped),
    .ram_enable(gram_ram.enable),
    .ram_write(gram_ram.write),
    .ram_addr(gram_ram.addr),
    .mac_enable(mac.enable),
    .lut_write(lut.write),
    .mark_stale(lut.mark_stale),
    .build_pass(lut.build_pass),
    .swap_req(lut.swap_req),
    .swap_ack(lut.swap_ack),
    .adapt_busy(cfg.adapt_busy),
    .peak(cfg.peak),
    .grid(grid),
    .point_x(point_x)
);
