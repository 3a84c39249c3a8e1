module hmp_cfr_gen_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic idle,
    input logic reading,
    input logic access
);

  default clocking @(posedge clk);
  endclocking

  // The reset leaves start unknown like every other flop, so nothing is checked before the first
  // reset.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
  end

  default disable iff (!rst_n || !reset_seen);

  // a pulse only starts on an idle generator, never in a read or retire clock
  a_start_when_idle :
  assert property (start |-> idle);

  // table accesses never take a pulse read clock
  a_access_without_read :
  assert property (access |-> !reading);

  // 128 reads, then a clock without one
  a_read_burst :
  assert property ($rose(reading) |-> reading [* 128] ##1 !reading);

endmodule

bind hmp_cfr_gen hmp_cfr_gen_chk u_gen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .idle(state == STATE_IDLE),
    .reading(reading),
    .access(access)
);
