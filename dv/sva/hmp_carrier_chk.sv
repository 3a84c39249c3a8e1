module hmp_carrier_chk #(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] tvalid,
    input logic [1:0] tready,
    input logic [NUM_CARRIERS-1:0] enable,
    input logic [NUM_CARRIERS-1:0] underflow,
    input logic out_valid,
    input logic out_mark,
    input logic select_mark,
    input logic [NUM_CARRIERS-1:0][hmp_pkg::SAMPLE_WIDTH-1:0] gain
);

  localparam int unsigned CADENCE = hmp_pkg::CADENCE;

  logic [2:0] cadence;
  logic slot;
  logic started;
  logic [2:0] first_cadence;
  logic even_cadence;
  logic odd_cadence;

  // own cadence, counted from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cadence <= '0;
      started <= 1'b0;
      first_cadence <= '0;
    end else begin
      cadence <= (cadence == 3'(CADENCE - 1)) ? '0 : cadence + 1'b1;
      if (out_valid && !started) begin
        started <= 1'b1;
        first_cadence <= cadence;
      end
    end
  end

  assign slot = (cadence == 3'd0) || (cadence == 3'd2);
  assign even_cadence = (cadence == first_cadence);
  assign odd_cadence = (cadence == ((first_cadence + 3'd2) % 3'(CADENCE)));

  for (genvar q = 0; q < NUM_CARRIERS; q++) begin : g_carrier
    tready_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) tready[q] |-> slot);

    tready_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) tready[q] |-> enable[q]);

    enabled_ready :
    assert property (@(posedge clk) disable iff (!rst_n) (slot && enable[q]) |-> tready[q]);

    underflow_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) underflow[q] |-> $past(
        tready[q] && !tvalid[q]
    ));

    underflow_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tready[q] && !tvalid[q]) |=> underflow[q]);
  end

  if (NUM_CARRIERS < 2) begin : g_one
    tready_tied :
    assert property (@(posedge clk) !tready[1]);
  end

  // composite samples follow the slot cadence, the first one is sample 0
  valid_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> (out_valid == (even_cadence || odd_cadence)));

  mark_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_mark |-> (out_valid && (even_cadence || !started)));

  // the committed gains are read a stage before the product and must hold across it
  gain_held_at_mark :
  assert property (@(posedge clk) disable iff (!rst_n) select_mark |=> $stable(gain));

endmodule

bind hmp_carrier hmp_carrier_chk #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_carrier_chk (
    .clk(clk),
    .rst_n(control_rst_n),
    .tvalid(s_axis_tvalid[NUM_CARRIERS-1:0]),
    .tready(s_axis_tready),
    .enable(enable),
    .underflow(underflow),
    .out_valid(out.valid),
    .out_mark(out.mark),
    .select_mark(select_tag.valid && select_tag.mark),
    .gain(cfg.gain)
);
