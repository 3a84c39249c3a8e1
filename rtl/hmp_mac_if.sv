interface hmp_mac_if #(
    parameter int unsigned OPERAND_WIDTH = hmp_pkg::MAC_WIDTH,
    parameter int unsigned ACCUMULATOR_WIDTH = hmp_pkg::ACC_WIDTH
) (
    input logic clk,
    input logic rst_n
);

  import hmp_pkg::MAC_LANES;

  // operation issued in a cycle with enable high
  logic enable;
  hmp_pkg::mac_op_e op;
  logic [MAC_LANES-1:0] clear;
  logic signed [MAC_LANES-1:0][OPERAND_WIDTH-1:0] a_re;
  logic signed [MAC_LANES-1:0][OPERAND_WIDTH-1:0] a_im;
  logic signed [MAC_LANES-1:0][OPERAND_WIDTH-1:0] b_re;
  logic signed [MAC_LANES-1:0][OPERAND_WIDTH-1:0] b_im;
  logic signed [MAC_LANES-1:0][OPERAND_WIDTH-1:0] c_re;
  logic signed [MAC_LANES-1:0][OPERAND_WIDTH-1:0] c_im;

  // accumulators, updated MAC_LATENCY cycles after the issue
  logic acc_valid;
  logic signed [MAC_LANES-1:0][ACCUMULATOR_WIDTH-1:0] acc_re;
  logic signed [MAC_LANES-1:0][ACCUMULATOR_WIDTH-1:0] acc_im;

  modport client(
      output enable,
      output op,
      output clear,
      output a_re,
      output a_im,
      output b_re,
      output b_im,
      output c_re,
      output c_im,
      input acc_valid,
      input acc_re,
      input acc_im
  );
  modport array(
      input enable,
      input op,
      input clear,
      input a_re,
      input a_im,
      input b_re,
      input b_im,
      input c_re,
      input c_im,
      output acc_valid,
      output acc_re,
      output acc_im
  );
  modport monitor(
      input clk,
      input rst_n,
      input enable,
      input op,
      input clear,
      input a_re,
      input a_im,
      input b_re,
      input b_im,
      input c_re,
      input c_im,
      input acc_valid,
      input acc_re,
      input acc_im
  );

endinterface
