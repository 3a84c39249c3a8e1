module hmp_top_chk #(
    parameter int unsigned MEM_DEPTH = 4,
    parameter int unsigned UNITS = 1,
    parameter int unsigned SYNC_DELAY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,
    input logic [UNITS-1:0] leaves_high,
    input logic [UNITS-1:0] leaves_low,
    input logic build_start,
    input logic build_write,
    input logic window_write,
    input logic copy,
    input logic mark_stale,
    input logic build_pass,
    input logic build_swap_req,
    input logic swap_ack,
    input logic lutgen_ram_enable,
    input logic lutgen_ram_write,
    input logic [hmp_pkg::GRAM_ADDR_WIDTH-1:0] lutgen_ram_addr,
    input logic solve_ram_enable,
    input logic solve_ram_write,
    input logic [hmp_pkg::GRAM_ADDR_WIDTH-1:0] solve_ram_addr
);

  import hmp_pkg::*;

  localparam int unsigned CUR_FIRST = GRAM_VEC_BASE + VEC_CUR * 32;
  localparam int unsigned COEFS = COEF_PER_BRANCH * 2 * MEM_DEPTH;

  logic passed;
  logic acked;
  logic checked_rst_n;

  function automatic logic in_current(logic [GRAM_ADDR_WIDTH-1:0] addr);
    return (32'(addr) >= CUR_FIRST) && (32'(addr) < CUR_FIRST + COEFS);
  endfunction

  // The port history starts unknown, so each check waits until its depth is filled.
  logic [SYNC_DELAY:0] port_history_q;
  logic [SYNC_DELAY:0] history_filled_q = '0;

  always_ff @(posedge clk) begin
    port_history_q   <= {port_history_q[SYNC_DELAY-1:0], port_rst_n};
    history_filled_q <= {history_filled_q[SYNC_DELAY-1:0], 1'b1};
  end

  // every unit port sees the synchronized reset, and every leaf of every unit leaves and
  // enters reset one cycle after it
  assert property (@(posedge clk) history_filled_q[SYNC_DELAY-1] |->
                   rst_n == port_history_q[SYNC_DELAY-1]);
  assert property (@(posedge clk) history_filled_q[SYNC_DELAY] && port_history_q[SYNC_DELAY] |->
                   leaves_high == '1);
  assert property (@(posedge clk) history_filled_q[SYNC_DELAY] && !port_history_q[SYNC_DELAY] |->
                   leaves_low == '1);

  // The units reset from their leaves, a cycle after rst_n, so the checks of their state
  // follow the leaves.
  assign checked_rst_n = rst_n && (&leaves_high);

  // a passing build not yet followed by a reject or abort, and its swap acknowledge
  always_ff @(posedge clk) begin
    if (!checked_rst_n) begin
      passed <= 1'b0;
      acked  <= 1'b0;
    end else begin
      if (build_pass) begin
        passed <= 1'b1;
      end
      if (mark_stale || build_start) begin
        passed <= 1'b0;
      end
      if (build_start) begin
        acked <= 1'b0;
      end
      if (build_swap_req && swap_ack) begin
        acked <= 1'b1;
      end
    end
  end

  // Every output sample comes from one bank: the active bank is copied whole in one cycle,
  // and never in a cycle in which either source writes the shadow bank.
  copy_without_write :
  assert property (@(posedge clk) disable iff (!checked_rst_n) copy |-> !(build_write || window_write));

  one_shadow_source :
  assert property (@(posedge clk) disable iff (!checked_rst_n) !(build_write && window_write));

  // a rejected update never reaches the actuator
  swap_only_after_pass :
  assert property (@(posedge clk) disable iff (!checked_rst_n) build_swap_req |-> passed);

  no_stale_swap :
  assert property (@(posedge clk) disable iff (!checked_rst_n) mark_stale |=> !build_swap_req);

  current_after_swap :
  assert property (@(posedge clk) disable iff (!checked_rst_n) (lutgen_ram_enable && lutgen_ram_write && in_current(
      lutgen_ram_addr
  )) |-> acked);

  solve_keeps_current :
  assert property (@(posedge clk) disable iff (!checked_rst_n) (solve_ram_enable && solve_ram_write) |-> !in_current(
      solve_ram_addr
  ));

endmodule

bind hmp_top hmp_top_chk #(
    .MEM_DEPTH(MEM_DEPTH),
    .UNITS(12),
    .SYNC_DELAY(RESET_SYNC_STAGES)
) u_top_chk (
    .clk(clk),
    .rst_n(block_rst_n),
    .port_rst_n(rst_n),
    .leaves_high({
      &u_regs.leaf_rst_n,
      &u_carrier.leaf_rst_n,
      &u_interp.unit_rst_n,
      &u_cfr1.leaf_rst_n,
      &u_cfr2.leaf_rst_n,
      &u_dpd_act.leaf_rst_n,
      &u_guard.leaf_rst_n,
      &u_obs.leaf_rst_n,
      &u_align.leaf_rst_n,
      &u_gram.leaf_rst_n,
      &u_solve.leaf_rst_n,
      &u_lutgen.leaf_rst_n
    }),
    .leaves_low({
      ~|u_regs.leaf_rst_n,
      ~|u_carrier.leaf_rst_n,
      ~|u_interp.unit_rst_n,
      ~|u_cfr1.leaf_rst_n,
      ~|u_cfr2.leaf_rst_n,
      ~|u_dpd_act.leaf_rst_n,
      ~|u_guard.leaf_rst_n,
      ~|u_obs.leaf_rst_n,
      ~|u_align.leaf_rst_n,
      ~|u_gram.leaf_rst_n,
      ~|u_solve.leaf_rst_n,
      ~|u_lutgen.leaf_rst_n
    }),
    .build_start(build_phase.start),
    .build_write(lut_build.write),
    .window_write(u_dpd_act.lut_write),
    .copy(u_dpd_act.swap_do_q),
    .mark_stale(lut_build.mark_stale),
    .build_pass(lut_build.build_pass),
    .build_swap_req(lut_build.swap_req),
    .swap_ack(lut_build.swap_ack),
    .lutgen_ram_enable(lutgen_gram_ram.enable),
    .lutgen_ram_write(lutgen_gram_ram.write),
    .lutgen_ram_addr(lutgen_gram_ram.addr),
    .solve_ram_enable(solve_gram_ram.enable),
    .solve_ram_write(solve_gram_ram.write),
    .solve_ram_addr(solve_gram_ram.addr)
);
