module hmp_dpd_lut_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic write_enable,
    input logic copy,
    input logic [WIDTH-1:0] active
);

  // The reset leaf of the array starts unknown, so nothing is checked before it first falls.
  logic reset_seen_q = 1'b0;
  logic checked_rst_n;

  always_ff @(posedge clk) begin
    reset_seen_q <= reset_seen_q || !rst_n;
  end

  assign checked_rst_n = reset_seen_q && rst_n;

  // The active bank changes only in a copy cycle, so every read of a cycle sees one bank.
  // The bank is unknown until reset, and reset itself blocks the copy.
  active_stable :
  assert property (@(posedge clk) disable iff (!checked_rst_n) copy || $stable(active));

  no_write_in_copy :
  assert property (@(posedge clk) disable iff (!reset_seen_q) copy |-> !write_enable);

  // The constraints time the latch reset release against the second closing edge of each
  // gate, so neither gate may open at the first one. The copy gate is closed in reset by
  // the array itself.
  write_closed_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen_q) !rst_n |-> !write_enable);

  copy_closed_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen_q) $rose(rst_n) |-> !copy);

endmodule

bind hmp_lut_array hmp_dpd_lut_chk #(
    .WIDTH(ENTRIES * WIDTH)
) u_dpd_lut_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write_enable(write_enable),
    .copy(copy),
    .active({active_even, active_odd})
);
