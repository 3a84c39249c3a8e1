module hmp_carrier_cov #(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CARRIERS-1:0] enable,
    input logic [NUM_CARRIERS-1:0][hmp_pkg::PHASE_WIDTH-1:0] freq,
    input logic [NUM_CARRIERS-1:0] underflow,
    input logic out_valid,
    input logic out_mark
);

  typedef enum int unsigned {
    STAY_OFF,
    SWITCH_ON,
    SWITCH_OFF,
    RETUNE,
    HOLD
  } action_e;

  // -Wall reports the members that verilator adds to every covergroup, and each sample()
  // argument as hiding itself
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_carrier_commit with function sample (
      int unsigned carrier,
      action_e action,
      bit other_on
  );
    cp_carrier: coverpoint carrier {
      bins carrier0 = {0};
      bins carrier1 = {1};
    }
    cp_action: coverpoint action {
      bins stay_off = {STAY_OFF};
      bins switch_on = {SWITCH_ON};
      bins switch_off = {SWITCH_OFF};
      bins retune = {RETUNE};
      bins hold = {HOLD};
    }
    cp_other: coverpoint other_on {
      bins other_off = {0};
      bins other_on = {1};
    }
    x_carrier_action: cross cp_carrier, cp_action;
    x_action_other: cross cp_action, cp_other;
  endgroup

  covergroup cg_carrier_underflow with function sample (int unsigned carrier);
    cp_carrier: coverpoint carrier {
      bins carrier0 = {0};
      bins carrier1 = {1};
    }
  endgroup

  cg_carrier_commit commit_cg = new();
  cg_carrier_underflow underflow_cg = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // values in force, taken from the shadow registers at each commit marker
  logic [NUM_CARRIERS-1:0] enable_active;
  logic [NUM_CARRIERS-1:0][hmp_pkg::PHASE_WIDTH-1:0] freq_active;
  logic marked;

  assign marked = out_valid && out_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_active <= '0;
      freq_active <= '0;
    end else if (marked) begin
      enable_active <= enable;
      freq_active <= freq;
    end
  end

  function automatic action_e action_of(logic was_on, logic is_on, logic freq_changed);
    if (!was_on && !is_on) return STAY_OFF;
    if (!was_on) return SWITCH_ON;
    if (!is_on) return SWITCH_OFF;
    if (freq_changed) return RETUNE;
    return HOLD;
  endfunction

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    logic other_on;

    if (NUM_CARRIERS > 1) begin : g_other
      assign other_on = enable_active[1-carrier];
    end else begin : g_alone
      assign other_on = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (rst_n && marked) begin
        commit_cg.sample(carrier, action_of(enable_active[carrier], enable[carrier],
                                            freq[carrier] != freq_active[carrier]), other_on);
      end
      if (rst_n && underflow[carrier]) begin
        underflow_cg.sample(carrier);
      end
    end
  end

endmodule

bind hmp_carrier hmp_carrier_cov #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_carrier_cov (
    .clk(clk),
    .rst_n(control_rst_n),
    .enable(cfg.enable),
    .freq(cfg.freq),
    .underflow(cfg.underflow),
    .out_valid(out.valid),
    .out_mark(out.mark)
);
