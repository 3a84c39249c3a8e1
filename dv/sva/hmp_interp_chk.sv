module hmp_interp_chk #(
    parameter int unsigned RING = 10,
    parameter int unsigned OCCUPANCY_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic push,
    input logic pop,
    input logic [OCCUPANCY_WIDTH-1:0] occupancy,
    input logic out_valid,
    input logic out_mark
);

  localparam int unsigned FACTOR = hmp_pkg::INTERP_FACTOR;
  localparam int unsigned LANES = hmp_pkg::LANES;
  localparam int unsigned PERIOD = hmp_pkg::CADENCE;

  logic primed;
  logic output_seen;
  logic [2:0] primed_cycles;
  logic periodic;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed <= 1'b0;
      output_seen <= 1'b0;
      primed_cycles <= '0;
    end else begin
      if (out_valid) begin
        output_seen <= 1'b1;
      end
      if (pop) begin
        primed <= 1'b1;
      end
      if (primed && (primed_cycles != 3'(PERIOD))) begin
        primed_cycles <= primed_cycles + 1'b1;
      end
    end
  end

  assign periodic = (primed_cycles == 3'(PERIOD));

  // one engine serves I and Q on the two clocks after an input
  input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(occupancy) + (push ? FACTOR : 0) - (pop ? LANES : 0)) <= RING);

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      primed |-> (pop && (32'(occupancy) >= LANES)));

  occupancy_period :
  assert property (@(posedge clk) disable iff (!rst_n) periodic |-> (occupancy == $past(
      occupancy, PERIOD
  )));

  valid_continuous :
  assert property (@(posedge clk) disable iff (!rst_n) output_seen |-> out_valid);

  mark_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_mark |-> out_valid);

endmodule

bind hmp_interp hmp_interp_chk #(
    .RING(RING),
    .OCCUPANCY_WIDTH(OCCUPANCY_WIDTH)
) u_interp_chk (
    .clk(clk),
    .rst_n(unit_rst_n),
    .in_valid(in.valid),
    .push(push),
    .pop(pop),
    .occupancy(occupancy),
    .out_valid(out.valid),
    .out_mark(out.mark)
);
