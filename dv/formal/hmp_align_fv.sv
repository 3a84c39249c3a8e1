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

  hmp_phase_if phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_adapt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if ref_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if obs_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_mac_if mac (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.start = start;
  assign phase.abort = abort;
  assign phase.grant = 1'b0;
  assign cfg.phase = cfg_phase;
  assign ref_ram.rdata = ref_rdata;
  assign obs_ram.rdata = obs_rdata;
  assign mac.acc_valid = acc_valid;
  assign mac.acc_re = acc_re;
  assign mac.acc_im = acc_im;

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

  // The array and RAM use of the alignment is checked in simulation only (hmp_adapt_own_chk).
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
      .uses({mac.enable, ref_ram.enable, obs_ram.enable})
  );

  // induction helpers: the alignment runs only after a start
  logic [3:0] state;

  assign state = u_align.state;

  busy_when_started :
  assert property (@(posedge clk) !u_phase_chk.check || (state == 4'd0) || u_phase_chk.owner_q);

  idle_after_answer :
  assert property (@(posedge clk) !u_phase_chk.check || !u_phase_chk.owner_q || (state != 4'd0) ||
      phase.done || phase.reject || phase.abort_ack);

  answers_leave :
  assert property (@(posedge clk) !u_phase_chk.check ||
      !(phase.done || phase.reject || phase.abort_ack) || (state == 4'd0));

  abort_wait_short :
  assert property (@(posedge clk) !u_phase_chk.check || (u_phase_chk.abort_wait_q <= 7'd1));

endmodule
