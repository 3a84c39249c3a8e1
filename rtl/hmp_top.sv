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

  localparam int unsigned RESET_SYNC_STAGES = 2;

  logic block_rst_n;
  logic [1:0] carrier_tvalid;
  logic [1:0][IQ_WIDTH-1:0] carrier_tdata;

  // Every unit takes the synchronized reset on its port and registers its own leaves, so
  // the block leaves reset one cycle after this net rises, every unit on the same cycle.
  hmp_reset_sync #(
      .STAGES(RESET_SYNC_STAGES)
  ) u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .synced_rst_n(block_rst_n)
  );

  hmp_iq_if #(.LANES(1)) composite (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) interp_out (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) cfr1_out (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) cfr2_out (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) act_out (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_iq_if #(.LANES(LANES)) act_ref (
      .clk(clk),
      .rst_n(block_rst_n)
  );

  hmp_car_cfg_if #(.NUM_CARRIERS(NUM_CARRIERS)) car_cfg (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_cfr_cfg_if cfr1_cfg (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_cfr_cfg_if cfr2_cfg (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_dpd_cfg_if dpd_cfg (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_guard_cfg_if guard_cfg (
      .clk(clk),
      .rst_n(block_rst_n)
  );

  hmp_win_if lut_win (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_win_if pulse1_win (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_win_if pulse2_win (
      .clk(clk),
      .rst_n(block_rst_n)
  );

  // adaptation path
  hmp_adapt_cfg_if adapt_cfg (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_win_if coef_win (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_win_if cap_win (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_win_if gram_win (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_phase_if align_phase (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_phase_if gram_phase (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_phase_if solve_phase (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_phase_if build_phase (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_ram_port_if align_ref_ram (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_ram_port_if align_obs_ram (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_ram_port_if gram_ref_ram (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_ram_port_if gram_obs_ram (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) solve_gram_ram (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) lutgen_gram_ram (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_mac_if align_mac (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_mac_if solve_mac (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_mac_if lutgen_mac (
      .clk(clk),
      .rst_n(block_rst_n)
  );
  hmp_lut_if lut_build (
      .clk(clk),
      .rst_n(block_rst_n)
  );

  // carrier ports
  assign carrier_tvalid = {s1_axis_tvalid, s0_axis_tvalid};
  assign carrier_tdata = {s1_axis_tdata, s0_axis_tdata};

  hmp_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MEM_DEPTH(MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES),
      .NUM_CPG(NUM_CPG),
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_regs (
      .clk(clk),
      .rst_n(block_rst_n),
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
      .pulse2_win(pulse2_win),
      .adapt_cfg(adapt_cfg),
      .coef_win(coef_win),
      .cap_win(cap_win),
      .gram_win(gram_win)
  );

  hmp_carrier #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_carrier (
      .clk(clk),
      .rst_n(block_rst_n),
      .s_axis_tvalid(carrier_tvalid),
      .s_axis_tready({s1_axis_tready, s0_axis_tready}),
      .s_axis_tdata(carrier_tdata),
      .cfg(car_cfg),
      .out(composite)
  );

  hmp_interp u_interp (
      .clk(clk),
      .rst_n(block_rst_n),
      .in(composite),
      .out(interp_out)
  );

  hmp_cfr_stage #(
      .NUM_CPG(NUM_CPG)
  ) u_cfr1 (
      .clk(clk),
      .rst_n(block_rst_n),
      .in(interp_out),
      .out(cfr1_out),
      .cfg(cfr1_cfg),
      .pulse_win(pulse1_win)
  );

  hmp_cfr_stage #(
      .NUM_CPG(NUM_CPG)
  ) u_cfr2 (
      .clk(clk),
      .rst_n(block_rst_n),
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
      .rst_n(block_rst_n),
      .in(cfr2_out),
      .out(act_out),
      .ref_out(act_ref),
      .cfg(dpd_cfg),
      .lut_win(lut_win),
      .lut_build(lut_build)
  );

  hmp_guard u_guard (
      .clk(clk),
      .rst_n(block_rst_n),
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

  hmp_obs #(
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_obs (
      .clk(clk),
      .rst_n(block_rst_n),
      .obs_data(obs_data),
      .obs_valid(obs_valid),
      .tdd_tx_on(tdd_tx_on),
      .ref_in(act_ref),
      .cfg(adapt_cfg),
      .align_phase(align_phase),
      .gram_phase(gram_phase),
      .solve_phase(solve_phase),
      .build_phase(build_phase),
      .align_ref_ram(align_ref_ram),
      .align_obs_ram(align_obs_ram),
      .gram_ref_ram(gram_ref_ram),
      .gram_obs_ram(gram_obs_ram),
      .cap_win(cap_win)
  );

  hmp_align #(
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_align (
      .clk(clk),
      .rst_n(block_rst_n),
      .phase(align_phase),
      .cfg(adapt_cfg),
      .ref_ram(align_ref_ram),
      .obs_ram(align_obs_ram),
      .mac(align_mac)
  );

  hmp_gram #(
      .MEM_DEPTH(MEM_DEPTH),
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_gram (
      .clk(clk),
      .rst_n(block_rst_n),
      .phase(gram_phase),
      .cfg(adapt_cfg),
      .ref_ram(gram_ref_ram),
      .obs_ram(gram_obs_ram),
      .align_mac(align_mac),
      .solve_mac(solve_mac),
      .lutgen_mac(lutgen_mac),
      .solve_ram(solve_gram_ram),
      .lutgen_ram(lutgen_gram_ram),
      .gram_win(gram_win),
      .coef_win(coef_win)
  );

  hmp_solve #(
      .MEM_DEPTH(MEM_DEPTH)
  ) u_solve (
      .clk(clk),
      .rst_n(block_rst_n),
      .phase(solve_phase),
      .cfg(adapt_cfg),
      .gram_ram(solve_gram_ram),
      .mac(solve_mac)
  );

  hmp_lutgen #(
      .MEM_DEPTH(MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES)
  ) u_lutgen (
      .clk(clk),
      .rst_n(block_rst_n),
      .phase(build_phase),
      .cfg(adapt_cfg),
      .gram_ram(lutgen_gram_ram),
      .mac(lutgen_mac),
      .lut(lut_build)
  );

endmodule
