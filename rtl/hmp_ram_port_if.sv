interface hmp_ram_port_if #(
    parameter int unsigned ADDR_WIDTH = hmp_pkg::CAP_ADDR_WIDTH,
    parameter int unsigned DATA_WIDTH = hmp_pkg::CAP_DATA_WIDTH
) (
    input logic clk,
    input logic rst_n
);

  // read data follows a read enable by RAM_READ_LATENCY cycles
  logic enable;
  logic write;
  logic [ADDR_WIDTH-1:0] addr;
  logic [DATA_WIDTH-1:0] wdata;
  logic [DATA_WIDTH-1:0] rdata;

  modport master(output enable, output write, output addr, output wdata, input rdata);
  modport slave(input enable, input write, input addr, input wdata, output rdata);
  modport monitor(input clk, input rst_n, input enable, input write, input addr, input wdata, input rdata);

endinterface
