interface hmp_dpd_cfg_if (
    input logic clk,
    input logic rst_n
);

  // direct controls
  logic enable;
  logic swap_req;

  // shadow value, latched at the commit marker
  logic signed [hmp_pkg::SAMPLE_WIDTH-1:0] gain_out;

  // status and events
  logic swap_ack;
  logic stale;
  logic active_valid;
  logic [hmp_pkg::LANES-1:0] saturated;
  logic commit_done;
  logic swap_mark;
  logic out_valid;

  modport regs(
      output enable,
      output swap_req,
      output gain_out,
      input swap_ack,
      input stale,
      input active_valid,
      input saturated,
      input commit_done,
      input swap_mark,
      input out_valid
  );
  modport unit(
      input enable,
      input swap_req,
      input gain_out,
      output swap_ack,
      output stale,
      output active_valid,
      output saturated,
      output commit_done,
      output swap_mark,
      output out_valid
  );
  modport monitor(
      input clk,
      input rst_n,
      input enable,
      input swap_req,
      input gain_out,
      input swap_ack,
      input stale,
      input active_valid,
      input saturated,
      input commit_done,
      input swap_mark,
      input out_valid
  );

endinterface
