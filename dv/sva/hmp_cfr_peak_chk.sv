module hmp_cfr_peak_chk #(
    parameter int unsigned NUM_CPG = 4
) (
    input logic clk,
    input logic rst_n,
    input logic peak_even,
    input logic peak_odd,
    input logic early_peak,
    input logic [NUM_CPG-1:0] free,
    input logic [NUM_CPG-1:0] grant,
    input logic [NUM_CPG-1:0] start,
    input logic clip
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

  // qualification
  a_one_peak_per_pair :
  assert property (!(peak_even && peak_odd));

  // allocation
  a_grant_one_hot :
  assert property ($onehot0(grant));

  a_grant_only_free :
  assert property ((grant & ~free) == '0);

  a_grant_lowest_free :
  assert property ((grant != '0) |-> ((free & (grant - 1'b1)) == '0));

  a_peak_allocated_or_clipped :
  assert property (early_peak |=> ((start != '0) != clip));

  a_no_start_without_peak :
  assert property (!early_peak |=> (start == '0) && !clip);

  a_clip_only_when_full :
  assert property (early_peak && (free != '0) |=> !clip);

  // a generator takes its next pulse 129 clocks after its last one at the earliest
  logic [NUM_CPG-1:0][7:0] since_start;

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_CPG; index++) begin
      if (!rst_n) begin
        since_start[index] <= '1;
      end else if (start[index]) begin
        since_start[index] <= 8'd1;
      end else if (since_start[index] != '1) begin
        since_start[index] <= since_start[index] + 1'b1;
      end
    end
  end

  for (genvar index = 0; index < NUM_CPG; index++) begin : g_spacing
    a_start_spacing :
    assert property (start[index] |-> since_start[index] >= 8'd129);
  end

endmodule

bind hmp_cfr_peak hmp_cfr_peak_chk #(
    .NUM_CPG(NUM_CPG)
) u_peak_chk (
    .clk(clk),
    .rst_n(rst_n),
    .peak_even(peak_even),
    .peak_odd(peak_odd),
    .early_peak(early_peak),
    .free(free),
    .grant(grant),
    .start(pulse.start),
    .clip(cfg.clip)
);
