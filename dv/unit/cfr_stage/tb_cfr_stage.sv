module tb_cfr_stage #(
    parameter int unsigned NUM_CPG = 4
) (
    input logic clk,
    input logic rst_n,

    // input stream
    input logic in_valid,
    input logic [63:0] in_data,
    input logic in_mark,

    // output stream
    output logic out_valid,
    output logic [63:0] out_data,
    output logic out_mark,

    // configuration
    input logic cfg_enable,
    input logic [15:0] cfg_thresh,
    output logic cfg_clip,
    output logic cfg_table_error,
    output logic cfg_table_valid,

    // pulse table window
    input logic win_req,
    input logic win_write,
    input logic [13:0] win_addr,
    input logic [31:0] win_wdata,
    output logic win_ack,
    output logic win_err,
    output logic [31:0] win_rdata
);

  hmp_iq_if #(
      .LANES(hmp_pkg::LANES)
  ) in_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_iq_if #(
      .LANES(hmp_pkg::LANES)
  ) out_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_cfr_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if pulse_win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign in_stream.valid = in_valid;
  assign in_stream.data = in_data;
  assign in_stream.mark = in_mark;
  assign out_valid = out_stream.valid;
  assign out_data = out_stream.data;
  assign out_mark = out_stream.mark;

  assign cfg.enable = cfg_enable;
  assign cfg.thresh = cfg_thresh;
  assign cfg_clip = cfg.clip;
  assign cfg_table_error = cfg.table_error;
  assign cfg_table_valid = cfg.table_valid;

  assign pulse_win.req = win_req;
  assign pulse_win.write = win_write;
  assign pulse_win.addr = win_addr;
  assign pulse_win.wdata = win_wdata;
  assign win_ack = pulse_win.ack;
  assign win_err = pulse_win.err;
  assign win_rdata = pulse_win.rdata;

  hmp_cfr_stage #(
      .NUM_CPG(NUM_CPG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(in_stream),
      .out(out_stream),
      .cfg(cfg),
      .pulse_win(pulse_win)
  );

endmodule
