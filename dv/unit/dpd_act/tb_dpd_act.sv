module tb_dpd_act #(
    parameter int unsigned MEM_DEPTH   = 4,
    parameter int unsigned LUT_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // input stream
    input logic in_valid,
    input logic [63:0] in_data,
    input logic in_mark,

    // output and reference streams
    output logic out_valid,
    output logic [63:0] out_data,
    output logic out_mark,
    output logic ref_valid,
    output logic [63:0] ref_data,
    output logic ref_mark,

    // configuration
    input logic cfg_enable,
    input logic cfg_swap_req,
    input logic [15:0] cfg_gain_out,
    output logic cfg_swap_ack,
    output logic cfg_stale,
    output logic cfg_active_valid,
    output logic [1:0] cfg_saturated,
    output logic cfg_commit_done,
    output logic cfg_swap_mark,
    output logic cfg_out_valid,

    // lut window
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
  hmp_iq_if #(
      .LANES(hmp_pkg::LANES)
  ) ref_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_dpd_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if lut_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_lut_if lut_build (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // the LUT build port is idle in this testbench
  assign lut_build.write = 1'b0;
  assign lut_build.branch = '0;
  assign lut_build.entry = '0;
  assign lut_build.wdata = '0;
  assign lut_build.mark_stale = 1'b0;
  assign lut_build.build_pass = 1'b0;
  assign lut_build.swap_req = 1'b0;

  assign in_stream.valid = in_valid;
  assign in_stream.data = in_data;
  assign in_stream.mark = in_mark;
  assign out_valid = out_stream.valid;
  assign out_data = out_stream.data;
  assign out_mark = out_stream.mark;
  assign ref_valid = ref_stream.valid;
  assign ref_data = ref_stream.data;
  assign ref_mark = ref_stream.mark;

  assign cfg.enable = cfg_enable;
  assign cfg.swap_req = cfg_swap_req;
  assign cfg.gain_out = cfg_gain_out;
  assign cfg_swap_ack = cfg.swap_ack;
  assign cfg_stale = cfg.stale;
  assign cfg_active_valid = cfg.active_valid;
  assign cfg_saturated = cfg.saturated;
  assign cfg_commit_done = cfg.commit_done;
  assign cfg_swap_mark = cfg.swap_mark;
  assign cfg_out_valid = cfg.out_valid;

  assign lut_win.req = win_req;
  assign lut_win.write = win_write;
  assign lut_win.addr = win_addr;
  assign lut_win.wdata = win_wdata;
  assign win_ack = lut_win.ack;
  assign win_err = lut_win.err;
  assign win_rdata = lut_win.rdata;

  hmp_dpd_act #(
      .MEM_DEPTH  (MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(in_stream),
      .out(out_stream),
      .ref_out(ref_stream),
      .cfg(cfg),
      .lut_win(lut_win),
      .lut_build(lut_build)
  );

endmodule
