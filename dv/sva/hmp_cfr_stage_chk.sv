module hmp_cfr_stage_chk #(
    parameter int unsigned LATENCY = 81
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_mark,
    input logic out_valid,
    input logic out_mark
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

  // input valid and mark, delayed by the stage latency
  logic [LATENCY-1:0] valid_line;
  logic [LATENCY-1:0] mark_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
      mark_line  <= '0;
    end else begin
      valid_line <= {valid_line[LATENCY-2:0], in_valid};
      mark_line  <= {mark_line[LATENCY-2:0], in_valid & in_mark};
    end
  end

  a_valid_latency :
  assert property (out_valid == valid_line[LATENCY-1]);

  a_mark_latency :
  assert property (out_mark == mark_line[LATENCY-1]);

endmodule

bind hmp_cfr_stage hmp_cfr_stage_chk u_stage_chk (
    .clk(clk),
    .rst_n(leaf_rst_n[LEAF_MAIN]),
    .in_valid(in.valid),
    .in_mark(in.mark),
    .out_valid(out.valid),
    .out_mark(out.mark)
);
