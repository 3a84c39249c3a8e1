module hmp_adapt_own_chk (
    input logic clk,
    input logic rst_n,
    input hmp_pkg::phase_e phase,
    input logic align_mac,
    input logic solve_mac,
    input logic lutgen_mac,
    input logic gram_issue,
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
  assert property (@(posedge clk) disable iff (!rst_n) gram_issue |-> phase == PHASE_ACCUM);

  // The array selects its operands by the phase of the previous cycle, so no unit issues in
  // the first cycle of its phase.
  phase_e previous_phase;

  always_ff @(posedge clk) begin
    previous_phase <= phase;
  end

  assert property (@(posedge clk) disable iff (!rst_n) align_mac |-> previous_phase == PHASE_ALIGN);
  assert property (@(posedge clk) disable iff (!rst_n) solve_mac |-> previous_phase == PHASE_SOLVE);
  assert property (@(posedge clk) disable iff (!rst_n)
      lutgen_mac |-> previous_phase inside {PHASE_BUILD, PHASE_SWAP});
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_issue |-> previous_phase == PHASE_ACCUM);

endmodule

bind hmp_top hmp_adapt_own_chk u_adapt_own_chk (
    .clk(clk),
    .rst_n(block_rst_n && (&u_obs.leaf_rst_n)),
    .phase(adapt_cfg.phase),
    .align_mac(align_mac.enable),
    .solve_mac(solve_mac.enable),
    .lutgen_mac(lutgen_mac.enable),
    .gram_issue(u_gram.issue),
    .solve_ram(solve_gram_ram.enable),
    .lutgen_ram(lutgen_gram_ram.enable),
    .lut_write(lut_build.write)
);
