module hmp_align_fv #(
    parameter int unsigned CAPTURE_LEN = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input hmp_pkg::phase_e cfg_phase,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] ref_rdata,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] obs_rdata,
    input logic acc_valid,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_re,
    input logic signed [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] acc_im
);

  import hmp_pkg::*;

  `include "hmp_adapt_fv_client.svh"

  // capture ram ports
  hmp_ram_port_if ref_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if obs_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.grant   = 1'b0;
  assign ref_ram.rdata = ref_rdata;
  assign obs_ram.rdata = obs_rdata;

  hmp_align #(
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .cfg(cfg),
      .ref_ram(ref_ram),
      .obs_ram(obs_ram),
      .mac(mac)
  );

  // handshake, and the array and RAM used only while started
  hmp_phase_fv_chk #(
      .USES(3)
  ) u_phase_chk (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .abort(abort),
      .grant(1'b0),
      .done(phase.done),
      .reject(phase.reject),
      .abort_ack(phase.abort_ack),
      .swapped(phase.swapped),
      .idle(u_align.state == 4'd0),
      .uses({mac.enable, ref_ram.enable, obs_ram.enable})
  );

endmodule
