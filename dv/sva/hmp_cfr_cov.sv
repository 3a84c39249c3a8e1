module hmp_cfr_cov #(
    parameter int unsigned NUM_CPG = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [hmp_pkg::CFR_STAGES-1:0][NUM_CPG-1:0] start,
    input logic [hmp_pkg::CFR_STAGES-1:0] clip,
    input logic [hmp_pkg::CFR_STAGES-1:0] odd
);

  // a generator started in cycle t takes no peak before cycle t + 129
  localparam int unsigned WINDOW = hmp_pkg::CPG_BUSY_CLOCKS;
  localparam int unsigned COUNT_WIDTH = $clog2(WINDOW + 1);
  localparam int unsigned TOP = NUM_CPG + 2;

  // -Wall reports the members that verilator adds to every covergroup, and each sample()
  // argument as hiding itself
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_cfr_peak with function sample (
      int unsigned stage,
      int unsigned free,
      int unsigned others,
      int unsigned excess,
      bit lane,
      bit clipped
  );
    cp_stage: coverpoint stage {
      bins stage1 = {0};
      bins stage2 = {1};
    }
    cp_free: coverpoint free {bins free[] = {[0 : NUM_CPG]};}
    cp_others: coverpoint others {bins others[] = {[0 : TOP]};}
    cp_excess: coverpoint excess {
      bins below_limit = {0};
      bins at_limit = {1};
      bins one_over = {2};
      bins two_over = {3};
    }
    cp_lane: coverpoint lane {
      bins lane0 = {0};
      bins lane1 = {1};
    }
    cp_outcome: coverpoint clipped {
      bins allocated = {0};
      bins hard_clip = {1};
    }
    x_stage_free: cross cp_stage, cp_free;
    x_stage_others: cross cp_stage, cp_others;
    x_stage_excess: cross cp_stage, cp_excess;
    x_stage_lane_outcome: cross cp_stage, cp_lane, cp_outcome;
  endgroup

  cg_cfr_peak peak_cg = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // peaks in the window counting this one: below the generator count, at it, one past it, two or more
  function automatic int unsigned excess_of(int unsigned others);
    if (others + 1 < NUM_CPG) return 0;
    if (others + 1 == NUM_CPG) return 1;
    if (others + 1 == NUM_CPG + 1) return 2;
    return 3;
  endfunction

  for (genvar stage = 0; stage < hmp_pkg::CFR_STAGES; stage++) begin : g_stage
    logic started;
    logic peak;
    logic [WINDOW-1:0] start_history;
    logic [WINDOW-1:0] peak_history;
    logic [COUNT_WIDTH-1:0] busy;
    logic [COUNT_WIDTH-1:0] others;

    assign started = start[stage] != '0;
    assign peak = started || clip[stage];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_history <= '0;
        peak_history <= '0;
        busy <= '0;
        others <= '0;
      end else begin
        start_history <= {start_history[WINDOW-2:0], started};
        peak_history <= {peak_history[WINDOW-2:0], peak};
        busy <= busy + COUNT_WIDTH'(started) - COUNT_WIDTH'(start_history[WINDOW-1]);
        others <= others + COUNT_WIDTH'(peak) - COUNT_WIDTH'(peak_history[WINDOW-1]);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && peak) begin
        peak_cg.sample(stage, NUM_CPG - int'(busy), int'(others) > TOP ? TOP : int'(others),
                       excess_of(int'(others)), odd[stage], clip[stage]);
      end
    end
  end

endmodule

bind hmp_top hmp_cfr_cov #(
    .NUM_CPG(NUM_CPG)
) u_cfr_cov (
    .clk(clk),
    .rst_n(cfr1_cfg.rst_n),
    .start({u_cfr2.pulse.start, u_cfr1.pulse.start}),
    .clip({cfr2_cfg.clip, cfr1_cfg.clip}),
    .odd({u_cfr2.pulse.odd, u_cfr1.pulse.odd})
);
