module hmp_cfr_stage
  import hmp_pkg::*;
#(
    parameter int unsigned NUM_CPG = 4
) (
    input logic clk,
    input logic rst_n,
    hmp_iq_if.sink in,
    hmp_iq_if.source out,
    hmp_cfr_cfg_if.stage cfg,
    hmp_win_if.slave pulse_win
);

  if (NUM_CPG < 2 || NUM_CPG > 8) begin : g_range
    $error("hmp_cfr_stage: NUM_CPG must be 2 to 8");
  end

  // reset leaves: the peak unit, the main delay and output, then one per generator
  localparam int unsigned LEAF_PEAK = 0;
  localparam int unsigned LEAF_MAIN = 1;
  localparam int unsigned LEAF_GEN = 2;
  localparam int unsigned LEAVES = LEAF_GEN + NUM_CPG;

  logic [LEAVES-1:0] leaf_rst_n;

  hmp_reset_leaves #(
      .LEAVES(LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  // a local copy of the configuration gives the units their own modports
  hmp_cfr_cfg_if unit_cfg (
      .clk  (clk),
      .rst_n(leaf_rst_n[LEAF_MAIN])
  );

  assign unit_cfg.enable = cfg.enable;
  assign unit_cfg.thresh = cfg.thresh;
  assign cfg.clip = unit_cfg.clip;
  assign cfg.table_error = unit_cfg.table_error;
  assign cfg.table_valid = unit_cfg.table_valid;

  hmp_cfr_pulse_if #(
      .NUM_CPG(NUM_CPG)
  ) pulse (
      .clk  (clk),
      .rst_n(leaf_rst_n[LEAF_MAIN])
  );

  hmp_cfr_peak #(
      .NUM_CPG(NUM_CPG)
  ) u_peak (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_PEAK]),
      .in(in),
      .cfg(unit_cfg.peak),
      .pulse(pulse.peak)
  );

  hmp_cfr_cpg #(
      .NUM_CPG(NUM_CPG)
  ) u_cpg (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_MAIN]),
      .gen_rst_n(leaf_rst_n[LEAVES-1:LEAF_GEN]),
      .pulse(pulse.cpg),
      .out(out),
      .cfg(unit_cfg.cpg),
      .pulse_win(pulse_win)
  );

endmodule
