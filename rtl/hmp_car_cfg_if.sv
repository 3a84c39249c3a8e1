interface hmp_car_cfg_if #(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n
);

  // shadow values, stable from commit arming until commit_done
  logic [NUM_CARRIERS-1:0] enable;
  logic [NUM_CARRIERS-1:0][hmp_pkg::PHASE_WIDTH-1:0] freq;
  logic signed [NUM_CARRIERS-1:0][hmp_pkg::SAMPLE_WIDTH-1:0] gain;

  // frame strobe rising edge with a commit armed, one clock
  logic commit_start;

  // events
  logic [NUM_CARRIERS-1:0] underflow;

  modport regs(output enable, output freq, output gain, output commit_start, input underflow);
  modport unit(input enable, input freq, input gain, input commit_start, output underflow);
  modport monitor(
      input clk,
      input rst_n,
      input enable,
      input freq,
      input gain,
      input commit_start,
      input underflow
  );

endinterface
