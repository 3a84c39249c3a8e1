interface hmp_win_if #(
    parameter int unsigned ADDR_WIDTH = hmp_pkg::WIN_ADDR_WIDTH
) (
    input logic clk,
    input logic rst_n
);

  logic req;
  logic write;
  logic [ADDR_WIDTH-1:0] addr;
  logic [31:0] wdata;
  logic ack;
  logic err;
  logic [31:0] rdata;

  modport master(output req, output write, output addr, output wdata, input ack, input err, input rdata);
  modport slave(input req, input write, input addr, input wdata, output ack, output err, output rdata);
  modport monitor(
      input clk,
      input rst_n,
      input req,
      input write,
      input addr,
      input wdata,
      input ack,
      input err,
      input rdata
  );

endinterface
