module eqy_solve
  import hmp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2047:0] stimulus,
    output logic [4095:0] response
);

  hmp_phase_if phase (
      .clk  (clk),
      .rst_n(rst_n)
  );

  hmp_adapt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) gram_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );

  hmp_mac_if mac (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // every input of the solve from one free vector, every output into one
  assign {phase.start, phase.abort, phase.grant, cfg.phase, cfg.mu, cfg.lambda, cfg.pivot_log2,
          cfg.prescale, gram_ram.rdata, mac.acc_valid, mac.acc_re, mac.acc_im} = stimulus;

  assign response = {
    phase.done,
    phase.reject,
    phase.reason,
    phase.abort_ack,
    phase.swapped,
    gram_ram.enable,
    gram_ram.write,
    gram_ram.addr,
    gram_ram.wdata,
    mac.enable,
    mac.op,
    mac.clear,
    mac.a_re,
    mac.a_im,
    mac.b_re,
    mac.b_im,
    mac.c_re,
    mac.c_im
  };

  hmp_solve dut (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .cfg(cfg),
      .gram_ram(gram_ram),
      .mac(mac)
  );

endmodule
