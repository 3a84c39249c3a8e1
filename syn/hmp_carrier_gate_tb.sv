`timescale 1ns / 10ps

module hmp_carrier_gate_tb #(
    parameter int unsigned NUM_CARRIERS = 2
);

  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned GainWidth = 16;

  logic clk;
  logic rst_n;

  // control outputs
  logic [NUM_CARRIERS-1:0] cfg_underflow;
  logic out_valid;
  logic out_mark;
  logic [1:0] s_axis_tready;

  // data outputs
  logic [31:0] out_data;

  logic [NUM_CARRIERS+3:0] control;
  logic [31:0] data;

  assign control = {cfg_underflow, out_valid, out_mark, s_axis_tready};
  assign data = {out_data};

  hmp_unit dut (
      .clk(clk),
      .rst_n(rst_n),
      .\cfg.enable ({NUM_CARRIERS{1'b0}}),
      .\cfg.freq ({NUM_CARRIERS * PhaseWidth{1'b0}}),
      .\cfg.gain ({NUM_CARRIERS * GainWidth{1'b0}}),
      .\cfg.commit_start (1'd0),
      .\cfg.underflow (cfg_underflow),
      .\out.valid (out_valid),
      .\out.data (out_data),
      .\out.mark (out_mark),
      .s_axis_tvalid(2'd0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(64'd0)
  );

  `include "hmp_gate_tb.svh"

endmodule
