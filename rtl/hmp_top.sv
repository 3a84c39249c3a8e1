module hmp_top #(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned MEM_DEPTH = 4,
    parameter int unsigned LUT_ENTRIES = 32,
    parameter int unsigned NUM_CPG = 4,
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,

    // apb4
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,

    // carrier 0
    input logic s0_axis_tvalid,
    output logic s0_axis_tready,
    input logic [31:0] s0_axis_tdata,

    // carrier 1
    input logic s1_axis_tvalid,
    output logic s1_axis_tready,
    input logic [31:0] s1_axis_tdata,

    // dac
    output logic [63:0] dac_data,
    output logic dac_valid,

    // observation
    input logic [55:0] obs_data,
    input logic obs_valid,

    // timing
    input logic frame_strobe,
    input logic tdd_tx_on,
    output logic pa_mute
);

  import hmp_pkg::*;

  logic [1:0] carrier_tvalid;
  logic [1:0] carrier_tready;
  logic [1:0][IQ_WIDTH-1:0] carrier_tdata;

  hmp_iq_if #(.LANES(1)) composite (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) interp_out (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) cfr1_out (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) cfr2_out (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) act_out (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) act_ref (
      .clk(clk),
      .rst_n(rst_n)
  );

  hmp_car_cfg_if #(.NUM_CARRIERS(NUM_CARRIERS)) car_cfg (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_cfr_cfg_if cfr1_cfg (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_cfr_cfg_if cfr2_cfg (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_dpd_cfg_if dpd_cfg (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_guard_cfg_if guard_cfg (
      .clk(clk),
      .rst_n(rst_n)
  );

  hmp_win_if lut_win (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_win_if pulse1_win (
      .clk(clk),
      .rst_n(rst_n)
  );
  hmp_win_if pulse2_win (
      .clk(clk),
      .rst_n(rst_n)
  );

  // carrier ports
  assign carrier_tvalid = {s1_axis_tvalid, s0_axis_tvalid};
  assign carrier_tdata = {s1_axis_tdata, s0_axis_tdata};
  assign s0_axis_tready = carrier_tready[0];
  assign s1_axis_tready = carrier_tready[1];

  hmp_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MEM_DEPTH(MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES),
      .NUM_CPG(NUM_CPG),
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .frame_strobe(frame_strobe),
      .car_cfg(car_cfg),
      .cfr1_cfg(cfr1_cfg),
      .cfr2_cfg(cfr2_cfg),
      .dpd_cfg(dpd_cfg),
      .guard_cfg(guard_cfg),
      .lut_win(lut_win),
      .pulse1_win(pulse1_win),
      .pulse2_win(pulse2_win)
  );

  hmp_carrier #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_carrier (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(carrier_tvalid),
      .s_axis_tready(carrier_tready),
      .s_axis_tdata(carrier_tdata),
      .cfg(car_cfg),
      .out(composite)
  );

  hmp_interp u_interp (
      .clk(clk),
      .rst_n(rst_n),
      .in(composite),
      .out(interp_out)
  );

  hmp_cfr_stage #(
      .NUM_CPG(NUM_CPG)
  ) u_cfr1 (
      .clk(clk),
      .rst_n(rst_n),
      .in(interp_out),
      .out(cfr1_out),
      .cfg(cfr1_cfg),
      .pulse_win(pulse1_win)
  );

  hmp_cfr_stage #(
      .NUM_CPG(NUM_CPG)
  ) u_cfr2 (
      .clk(clk),
      .rst_n(rst_n),
      .in(cfr1_out),
      .out(cfr2_out),
      .cfg(cfr2_cfg),
      .pulse_win(pulse2_win)
  );

  hmp_dpd_act #(
      .MEM_DEPTH(MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES)
  ) u_dpd_act (
      .clk(clk),
      .rst_n(rst_n),
      .in(cfr2_out),
      .out(act_out),
      .ref_out(act_ref),
      .cfg(dpd_cfg),
      .lut_win(lut_win)
  );

  hmp_guard u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .in(act_out),
      .cfr_out(cfr2_out),
      .cfg(guard_cfg),
      .cfr1_cfg(cfr1_cfg),
      .cfr2_cfg(cfr2_cfg),
      .dpd_cfg(dpd_cfg),
      .dac_data(dac_data),
      .dac_valid(dac_valid),
      .pa_mute(pa_mute)
  );

  // the adaptation units take these ports and the reference stream
  logic unused_adaptation;
  assign unused_adaptation = ^{obs_data, obs_valid, tdd_tx_on, act_ref.valid, act_ref.data, act_ref.mark};

endmodule
