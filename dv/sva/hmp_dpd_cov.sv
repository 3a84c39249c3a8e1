module hmp_dpd_cov (
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic out_mark,
    input logic apb_swap_req,
    input logic build_swap_req,
    input logic swap_ack,
    input logic swap_mark,
    input logic enable
);

  // five pairs hold two composite samples, so the pair index modulo five places a pair in the cadence
  localparam int unsigned CADENCE_PAIRS = hmp_pkg::INTERP_FACTOR;

  // -Wall reports the members that verilator adds to every covergroup, and each sample()
  // argument as hiding itself
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_dpd_swap with function sample (
      int unsigned position,
      bit from_build,
      bit with_commit,
      bit enabled
  );
    cp_position: coverpoint position {bins position[] = {[0 : CADENCE_PAIRS - 1]};}
    cp_source: coverpoint from_build {
      bins lut_swap = {0};
      bins build_grant = {1};
    }
    cp_commit: coverpoint with_commit {
      bins apart = {0};
      bins commit_same_pair = {1};
    }
    cp_enabled: coverpoint enabled {
      bins bypass = {0};
      bins enabled = {1};
    }
    x_position_source: cross cp_position, cp_source;
    x_commit_source: cross cp_commit, cp_source;
  endgroup

  cg_dpd_swap swap_cg = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  logic [2:0] position;
  logic from_build;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
      from_build <= 1'b0;
    end else begin
      if (out_valid) begin
        position <= position == 3'(CADENCE_PAIRS - 1) ? '0 : position + 1'b1;
      end
      if (swap_ack) begin
        from_build <= build_swap_req && !apb_swap_req;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && swap_mark) begin
      swap_cg.sample(int'(position), from_build, out_mark, enable);
    end
  end

endmodule

bind hmp_dpd_act hmp_dpd_cov u_dpd_cov (
    .clk(clk),
    .rst_n(rst_n && control_rst_n),
    .out_valid(out.valid),
    .out_mark(out.mark),
    .apb_swap_req(cfg.swap_req),
    .build_swap_req(lut_build.swap_req),
    .swap_ack(cfg.swap_ack),
    .swap_mark(cfg.swap_mark),
    .enable(cfg.enable)
);
