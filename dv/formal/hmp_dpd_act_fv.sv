module hmp_dpd_act_fv #(
    parameter int unsigned MEM_DEPTH   = 2,
    parameter int unsigned LUT_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input hmp_pkg::iq_t [hmp_pkg::LANES-1:0] in_data,
    input logic in_mark,
    input logic cfg_enable,
    input logic cfg_swap_req,
    input logic signed [hmp_pkg::SAMPLE_WIDTH-1:0] cfg_gain_out,
    input logic win_req,
    input logic win_write,
    input logic [hmp_pkg::WIN_ADDR_WIDTH-1:0] win_addr,
    input logic [31:0] win_wdata,
    input logic build_write,
    input logic [2:0] build_branch,
    input logic [5:0] build_entry,
    input logic [2*hmp_pkg::LUT_WIDTH-1:0] build_wdata,
    input logic build_mark_stale,
    input logic build_pass,
    input logic build_swap_req
);

  import hmp_pkg::*;

  `include "hmp_dpd_act_hookup.svh"

  assign lut_build.write = build_write;
  assign lut_build.branch = build_branch;
  assign lut_build.entry = build_entry;
  assign lut_build.wdata = build_wdata;
  assign lut_build.mark_stale = build_mark_stale;
  assign lut_build.build_pass = build_pass;
  assign lut_build.swap_req = build_swap_req;

  // checked from the first cycle after the unit's own reset leaves rise
  logic unit_rst_n;
  logic check;

  assign unit_rst_n = u_act.control_rst_n;

  hmp_fv_reset u_reset (
      .clk  (clk),
      .rst_n(unit_rst_n),
      .check(check)
  );

  // The LUT build holds its swap request until the acknowledge and writes nothing from the
  // request on (its own proof), and the register file serializes LUT_SWAP against a build,
  // because the LUT_SWAP access waits for the copy and is refused while a build runs.
  logic build_swap_open_q;
  logic swap_open_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      build_swap_open_q <= 1'b0;
      swap_open_q <= 1'b0;
    end else begin
      build_swap_open_q <= build_swap_req && !cfg.swap_ack;
      swap_open_q <= cfg_swap_req && !cfg.swap_ack;
    end
  end

  always_comb begin
    if (check) begin
      assume (!build_swap_open_q || build_swap_req);
      assume (!swap_open_q || cfg_swap_req);
      assume (!build_write || !(build_swap_req || build_swap_open_q));
      assume (!build_write || !(cfg_swap_req || swap_open_q));
    end
  end

  // a shadow write never meets the copy cycle
  logic [2*MEM_DEPTH-1:0] shadow_write;

  for (genvar branch = 0; branch < 2 * MEM_DEPTH; branch++) begin : g_branch
    assign shadow_write[branch] = u_act.g_lut[branch].u_lut.write_enable;
  end

  no_write_in_copy :
  assert property (@(posedge clk) !check || !u_act.swap_do_q || (shadow_write == '0));

  // the copy answers a request, once
  swap_ack_with_req :
  assert property (@(posedge clk) !check || !cfg.swap_ack || $past(cfg_swap_req || build_swap_req));

  swap_ack_pulse :
  assert property (@(posedge clk) !check || !(cfg.swap_ack && $past(cfg.swap_ack)));

  // A pair reads every LUT into the read register at the edge where it leaves the index
  // stage, six cycles after it enters, and nothing after that register sees the latches, so
  // a copy falls between two pairs. The first pair read in or after the copy cycle carries
  // the swap mark to the output, for the rest of the pipeline.
  localparam int unsigned READ_STAGE = 6;
  localparam int unsigned READ_TO_OUT = ACT_LATENCY - READ_STAGE;

  logic [READ_STAGE-1:0] valid_history_q;
  logic [READ_TO_OUT-1:0] first_history_q;
  logic read_valid;
  logic first_read;
  logic pending_q;

  assign read_valid = valid_history_q[READ_STAGE-1];
  assign first_read = read_valid && (pending_q || cfg.swap_ack);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      valid_history_q <= '0;
      first_history_q <= '0;
      pending_q <= 1'b0;
    end else begin
      valid_history_q <= {valid_history_q[READ_STAGE-2:0], in_valid};
      first_history_q <= {first_history_q[READ_TO_OUT-2:0], first_read};
      pending_q <= (pending_q || cfg.swap_ack) && !read_valid;
    end
  end

  swap_mark_on_first_pair :
  assert property (@(posedge clk) !check || (cfg.swap_mark == first_history_q[READ_TO_OUT-1]));

  pending_matches :
  assert property (@(posedge clk) !check || (pending_q == u_act.swap_pending_q));

  // The window answers at most two cycles after the request rises, the second when the
  // request meets a copy cycle.
  logic [1:0] win_wait_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n || !win_req || lut_win.ack) begin
      win_wait_q <= '0;
    end else if (win_wait_q != 2'd3) begin
      win_wait_q <= win_wait_q + 1'b1;
    end
  end

  window_ack_in_time :
  assert property (@(posedge clk) !check || (win_wait_q <= 2'd2));

endmodule
