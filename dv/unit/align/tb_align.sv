module tb_align
  import hmp_pkg::*;
#(
    parameter int unsigned CAPTURE_LEN = 4096,
    parameter bit REAL_ARRAY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // phase handshake and the phase seen by the checker
    input logic phase_start,
    input logic phase_abort,
    input logic [2:0] phase_now,
    output logic phase_done,
    output logic phase_reject,
    output logic [3:0] phase_reason,
    output logic phase_abort_ack,
    output logic phase_swapped,

    // results
    output logic [7:0] align_delay,
    output logic [15:0] align_frac,
    output logic [31:0] align_gain,
    output logic [CAP_ADDR_WIDTH:0] n_first,
    output logic [CAP_ADDR_WIDTH:0] n_last,

    // internal state, so aborts can be placed in every pass
    output logic [3:0] unit_state,

    // capture rams, served by the testbench
    output logic ref_enable,
    output logic ref_write,
    output logic [CAP_ADDR_WIDTH-1:0] ref_addr,
    output logic [CAP_DATA_WIDTH-1:0] ref_wdata,
    input logic [CAP_DATA_WIDTH-1:0] ref_rdata,
    output logic obs_enable,
    output logic obs_write,
    output logic [CAP_ADDR_WIDTH-1:0] obs_addr,
    output logic [CAP_DATA_WIDTH-1:0] obs_wdata,
    input logic [CAP_DATA_WIDTH-1:0] obs_rdata,

    // shared array, served by the testbench model unless REAL_ARRAY is set
    output logic mac_enable,
    output logic [1:0] mac_op,
    output logic [MAC_LANES-1:0] mac_clear,
    output logic [MAC_LANES*MAC_WIDTH-1:0] mac_a_re,
    output logic [MAC_LANES*MAC_WIDTH-1:0] mac_a_im,
    output logic [MAC_LANES*MAC_WIDTH-1:0] mac_b_re,
    output logic [MAC_LANES*MAC_WIDTH-1:0] mac_b_im,
    output logic [MAC_LANES*MAC_WIDTH-1:0] mac_c_re,
    output logic [MAC_LANES*MAC_WIDTH-1:0] mac_c_im,
    input logic model_acc_valid,
    input logic [MAC_LANES*ACC_WIDTH-1:0] model_acc_re,
    input logic [MAC_LANES*ACC_WIDTH-1:0] model_acc_im,
    output logic acc_valid,
    output logic [MAC_LANES*ACC_WIDTH-1:0] acc_re,
    output logic [MAC_LANES*ACC_WIDTH-1:0] acc_im
);

  hmp_mac_if mac (
      .clk  (clk),
      .rst_n(rst_n)
  );
  `include "hmp_phase_ifs.svh"
  `include "hmp_align_hookup.svh"

  assign phase.start = phase_start;
  assign phase.abort = phase_abort;
  assign phase.grant = 1'b0;
  assign cfg.phase = phase_e'(phase_now);
  assign phase_done = phase.done;
  assign phase_reject = phase.reject;
  assign phase_reason = phase.reason;
  assign phase_abort_ack = phase.abort_ack;
  assign phase_swapped = phase.swapped;

  assign align_delay = cfg.align_delay;
  assign align_frac = cfg.align_frac;
  assign align_gain = cfg.align_gain;
  assign n_first = cfg.n_first;
  assign n_last = cfg.n_last;
  assign unit_state = u_align.state;

  assign ref_enable = ref_ram.enable;
  assign ref_write = ref_ram.write;
  assign ref_addr = ref_ram.addr;
  assign ref_wdata = ref_ram.wdata;
  assign ref_ram.rdata = ref_rdata;
  assign obs_enable = obs_ram.enable;
  assign obs_write = obs_ram.write;
  assign obs_addr = obs_ram.addr;
  assign obs_wdata = obs_ram.wdata;
  assign obs_ram.rdata = obs_rdata;

  assign mac_enable = mac.enable;
  assign mac_op = mac.op;
  assign mac_clear = mac.clear;
  assign mac_a_re = mac.a_re;
  assign mac_a_im = mac.a_im;
  assign mac_b_re = mac.b_re;
  assign mac_b_im = mac.b_im;
  assign mac_c_re = mac.c_re;
  assign mac_c_im = mac.c_im;
  assign acc_valid = mac.acc_valid;
  assign acc_re = mac.acc_re;
  assign acc_im = mac.acc_im;

  if (REAL_ARRAY) begin : g_array
    // the array runs at its own widths, as the gram unit connects it
    hmp_mac_if #(
        .OPERAND_WIDTH(ARRAY_WIDTH),
        .ACCUMULATOR_WIDTH(ARRAY_ACC_WIDTH)
    ) array_bus (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign array_bus.enable = mac.enable;
    assign array_bus.op = mac.op;
    assign array_bus.clear = mac.clear;
    assign mac.acc_valid = array_bus.acc_valid;

    for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_lane
      assign array_bus.a_re[lane] = ARRAY_WIDTH'($signed(mac.a_re[lane]));
      assign array_bus.a_im[lane] = ARRAY_WIDTH'($signed(mac.a_im[lane]));
      assign array_bus.b_re[lane] = ARRAY_WIDTH'($signed(mac.b_re[lane]));
      assign array_bus.b_im[lane] = ARRAY_WIDTH'($signed(mac.b_im[lane]));
      assign array_bus.c_re[lane] = ARRAY_WIDTH'($signed(mac.c_re[lane]));
      assign array_bus.c_im[lane] = ARRAY_WIDTH'($signed(mac.c_im[lane]));
      assign mac.acc_re[lane] = array_bus.acc_re[lane][ACC_WIDTH-1:0];
      assign mac.acc_im[lane] = array_bus.acc_im[lane][ACC_WIDTH-1:0];
    end

    hmp_adapt_mac u_array (
        .clk(clk),
        .rst_n(rst_n),
        .word_exponent('0),
        .term_shift('0),
        .mac(array_bus)
    );

    logic unused_model;
    assign unused_model = model_acc_valid ^ (^model_acc_re) ^ (^model_acc_im);
  end else begin : g_model
    assign mac.acc_valid = model_acc_valid;
    assign mac.acc_re = model_acc_re;
    assign mac.acc_im = model_acc_im;
  end

endmodule
