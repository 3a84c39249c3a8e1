module hmp_regs_adapt_chk (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic adapt_busy,

    // commands
    input logic adapt_start,
    input logic build_start,
    input logic abort,
    input logic [7:0] iter_count,
    input logic [15:0] mu,
    input logic [255:0] settings,

    // requests refused during a run or build
    input logic lut_req,
    input logic swap_req,
    input logic [2:0] win_req,
    input logic [2:0] win_ack,
    input logic [2:0] win_write,
    input logic [2:0][hmp_pkg::WIN_ADDR_WIDTH-1:0] win_addr,

    // counter
    input logic clear_counters,
    input logic [hmp_pkg::COUNT_WIDTH-1:0] restart_count
);

  localparam int unsigned COEF = 0;
  localparam int unsigned CAPTURE = 1;
  localparam int unsigned GRAM = 2;

  // commands only when the rules allow them
  assert property (@(posedge clk) disable iff (!rst_n) (adapt_start || build_start) |-> !active);
  assert property (@(posedge clk) disable iff (!rst_n) adapt_start |=> iter_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({adapt_start, build_start, abort}));
  assert property (@(posedge clk) disable iff (!rst_n) adapt_start |=> active);
  assert property (@(posedge clk) disable iff (!rst_n) build_start |=> active);

  // one set of settings per run
  assert property (@(posedge clk) disable iff (!rst_n) active |=> $stable(settings));
  assert property (@(posedge clk) disable iff (!rst_n) active |=> $stable(
      iter_count
  ) && $stable(
      mu
  ));

  // refusals
  assert property (@(posedge clk) disable iff (!rst_n) lut_req |-> !active);
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> !active);
  assert property (@(posedge clk) disable iff (!rst_n) win_req[CAPTURE] |-> !adapt_busy && !win_write[CAPTURE]);
  assert property (@(posedge clk) disable iff (!rst_n) win_req[GRAM] |-> !active && !win_write[GRAM]);
  assert property (@(posedge clk) disable iff (!rst_n) win_req[COEF] |-> !active);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(win_req));
  for (genvar port = 0; port < 3; port++) begin : g_window
    assert property (@(posedge clk) disable iff (!rst_n)
        win_req[port] && !win_ack[port] |=> win_req[port] && $stable(
        win_addr[port]
    ) && $stable(
        win_write[port]
    ));
  end

  // restart counter
  assert property (@(posedge clk) disable iff (!rst_n) !clear_counters |=> restart_count >= $past(
      restart_count
  ));

endmodule

bind hmp_regs hmp_regs_adapt_chk u_regs_adapt_chk (
    .clk(clk),
    .rst_n(adapt_rst_n),
    .active(adapt_active),
    .adapt_busy(adapt_cfg.adapt_busy),
    .adapt_start(adapt_cfg.adapt_start),
    .build_start(adapt_cfg.build_start),
    .abort(adapt_cfg.abort),
    .iter_count(iter_count_q),
    .mu(mu_q),
    .settings(256'({
      adapt_cfg.obs_delay,
      adapt_cfg.settle,
      adapt_cfg.restart_limit,
      adapt_cfg.lambda,
      adapt_cfg.pivot_log2,
      adapt_cfg.gain_bound,
      adapt_cfg.dc_shift,
      adapt_cfg.dc_enable,
      adapt_cfg.sat_limit,
      adapt_cfg.silent_limit
    })),
    .lut_req(u_apb.lut_request),
    .swap_req(swap_request),
    .win_req({gram_win.req, cap_win.req, coef_win.req}),
    .win_ack({gram_win.ack, cap_win.ack, coef_win.ack}),
    .win_write({gram_win.write, cap_win.write, coef_win.write}),
    .win_addr({gram_win.addr, cap_win.addr, coef_win.addr}),
    .clear_counters(clear_counters),
    .restart_count(u_adapt.restart_count_q)
);
