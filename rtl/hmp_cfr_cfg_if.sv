interface hmp_cfr_cfg_if (
    input logic clk,
    input logic rst_n
);

  // shadow values, latched by the stage at the commit marker
  logic enable;
  logic [hmp_pkg::THRESH_WIDTH-1:0] thresh;

  // events and status
  logic clip;
  logic table_error;
  logic table_valid;

  modport regs(output enable, output thresh, input clip, input table_error, input table_valid);
  modport stage(input enable, input thresh, output clip, output table_error, output table_valid);
  modport peak(input enable, input thresh, output clip);
  modport cpg(output table_error, output table_valid);
  modport monitor(
      input clk,
      input rst_n,
      input enable,
      input thresh,
      input clip,
      input table_error,
      input table_valid
  );

endinterface
