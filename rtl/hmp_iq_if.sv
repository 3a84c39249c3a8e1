interface hmp_iq_if #(
    parameter int unsigned LANES = hmp_pkg::LANES
) (
    input logic clk,
    input logic rst_n
);

  logic valid;
  hmp_pkg::iq_t [LANES-1:0] data;
  logic mark;

  modport source(output valid, output data, output mark);
  modport sink(input valid, input data, input mark);
  modport monitor(input clk, input rst_n, input valid, input data, input mark);

endinterface
