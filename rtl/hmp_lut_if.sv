interface hmp_lut_if (
    input logic clk,
    input logic rst_n
);

  // shadow bank write, one entry per cycle
  logic write;
  logic [2:0] branch;
  logic [5:0] entry;
  logic [2*hmp_pkg::LUT_WIDTH-1:0] wdata;

  // build outcome and swap
  logic mark_stale;
  logic build_pass;
  logic swap_req;
  logic swap_ack;

  modport gen(
      output write,
      output branch,
      output entry,
      output wdata,
      output mark_stale,
      output build_pass,
      output swap_req,
      input swap_ack
  );
  modport act(
      input write,
      input branch,
      input entry,
      input wdata,
      input mark_stale,
      input build_pass,
      input swap_req,
      output swap_ack
  );
  modport monitor(
      input clk,
      input rst_n,
      input write,
      input branch,
      input entry,
      input wdata,
      input mark_stale,
      input build_pass,
      input swap_req,
      input swap_ack
  );

endinterface
