module hmp_adapt_own_chk (
    input logic clk,
    input logic rst_n,
    input hmp_pkg::phase_e phase,
    input logic align_mac,
    input logic solve_mac,
    input logic lutgen_mac,
    input logic solve_ram,
    input logic lutgen_ram,
    input logic lut_write
);

  import hmp_pkg::*;

  // the shared array and the gram ram belong to the phase that runs
  assert property (@(posedge clk) disable iff (!rst_n) align_mac |-> phase == PHASE_ALIGN);
  assert property (@(posedge clk) disable iff (!rst_n) solve_mac |-> phase == PHASE_SOLVE);
  assert property (@(posedge clk) disable iff (!rst_n) solve_ram |-> phase == PHASE_SOLVE);
  assert property (@(posedge clk) disable iff (!rst_n)
      (lutgen_mac || lutgen_ram || lut_write) |-> phase inside {PHASE_BUILD, PHASE_SWAP});

endmodule

bind hmp_top hmp_adapt_own_chk u_adapt_own_chk (
    .clk(clk),
    .rst_n(block_rst_n && (&u_obs.leaf_rst_n)),
    .phase(adapt_cfg.phase),
    .align_mac(align_mac.enable),
    .solve_mac(solve_mac.enable),
    .lutgen_mac(lutgen_mac.enable),
    .solve_ram(solve_gram_ram.enable),
    .lutgen_ram(lutgen_gram_ram.enable),
    .lut_write(lut_build.write)
);
