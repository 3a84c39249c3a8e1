module hmp_regs_chk (
    input logic clk,
    input logic rst_n,

    // apb
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic decoding,
    input logic held,

    // windows and swap
    input logic [3:0] request,
    input logic [3:0] ack,
    input logic [3:0] request_write,
    input logic [3:0][hmp_pkg::WIN_ADDR_WIDTH-1:0] request_addr,
    input logic [3:0][31:0] request_wdata,

    // interrupts
    input logic [hmp_pkg::IRQ_COUNT-1:0] irq_status,
    input logic [hmp_pkg::IRQ_COUNT-1:0] irq_enable,

    // commit
    input logic [1:0] commit_state,
    input logic commit_start,
    input logic [255:0] shadow,

    // counters
    input logic clear_counters,
    input logic [1:0][hmp_pkg::COUNT_WIDTH-1:0] underflow_count,

    // requests that meet
    input logic [hmp_pkg::APB_ADDR_WIDTH-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [hmp_pkg::IRQ_COUNT-1:0] irq_event,
    input logic [1:0] underflow,
    input logic frame_edge,
    input logic commit_write,
    input logic guard_mute,
    input logic guard_release
);

  localparam logic [1:0] COMMIT_IDLE = 2'd0;
  localparam logic [1:0] COMMIT_ARMED = 2'd1;
  localparam logic [1:0] COMMIT_IN_FLIGHT = 2'd2;

  // reset values
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0 && !irq);

  // apb rules, with a register access answered in the cycle after its decode
  assert property (@(posedge clk) disable iff (!rst_n) decoding && !held |=> pready);
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> pready && !pwrite && !pslverr);

  // window requests
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request));
  for (genvar port = 0; port < 4; port++) begin : g_window
    assert property (@(posedge clk) disable iff (!rst_n)
        request[port] && !ack[port] |=> request[port] && $stable(
        request_write[port]
    ) && $stable(
        request_addr[port]
    ) && $stable(
        request_wdata[port]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) request[port] && ack[port] |=> pready && !request[port]);
  end

  // interrupt line
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // commit
  assert property (@(posedge clk) disable iff (!rst_n) commit_state inside {[2'd0 : 2'd2]});
  assert property (@(posedge clk) disable iff (!rst_n) commit_state != COMMIT_IDLE |=> $stable(
      shadow
  ));
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |=> !commit_start);
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> commit_state == COMMIT_IN_FLIGHT);

  // an event sets its bit even when a W1C clears it in the same cycle
  for (genvar bit_index = 0; bit_index < hmp_pkg::IRQ_COUNT; bit_index++) begin : g_irq
    assert property (@(posedge clk) disable iff (!rst_n) irq_event[bit_index] |=> irq_status[bit_index]);
  end

  // a commit written in the cycle of a frame edge waits for the next edge
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_state == COMMIT_IDLE && commit_write && frame_edge |=> commit_state == COMMIT_ARMED);

  // refused writes
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && paddr == hmp_pkg::REG_CTRL && pwdata[hmp_pkg::CTRL_COMMIT_BIT]
      && $past(
      commit_state
  ) != COMMIT_IDLE |-> pslverr);
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && paddr == hmp_pkg::REG_GUARD_CTRL && pwdata[hmp_pkg::GUARD_MUTE_BIT]
      && pwdata[hmp_pkg::GUARD_RELEASE_BIT] |-> pslverr);
  assert property (@(posedge clk) disable iff (!rst_n) !(guard_mute && guard_release));

  // a clear and an underflow in the same cycle leave the count of that cycle
  for (genvar carrier = 0; carrier < 2; carrier++) begin : g_clear
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_counters |=> underflow_count[carrier] == 32'($past(
        underflow[carrier]
    )));
  end

  // counters
  for (genvar carrier = 0; carrier < 2; carrier++) begin : g_underflow
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_counters |=> underflow_count[carrier] >= $past(
        underflow_count[carrier]
    ));
  end

  // a commit starts only at a frame strobe edge while armed, and table writes wait for it
  assert property (@(posedge clk) disable iff (!rst_n) commit_start == $past(
      rst_n && commit_state == COMMIT_ARMED && frame_edge
  ));
  for (genvar port = 1; port < 3; port++) begin : g_table_idle
    assert property (@(posedge clk) disable iff (!rst_n)
        request[port] && request_write[port] |-> commit_state == COMMIT_IDLE);
  end

endmodule

bind hmp_regs hmp_regs_chk u_regs_chk (
    .clk(clk),
    .rst_n(apb_rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .decoding(u_apb.decoding),
    .held(u_apb.held_target),
    .request({swap_request, u_apb.pulse2_request, u_apb.pulse1_request, u_apb.lut_request}),
    .ack({dpd_cfg.swap_ack, pulse2_win.ack, pulse1_win.ack, lut_win.ack}),
    .request_write({write_q, pulse2_win.write, pulse1_win.write, lut_win.write}),
    .request_addr({hmp_pkg::WIN_ADDR_WIDTH'(0), pulse2_win.addr, pulse1_win.addr, lut_win.addr}),
    .request_wdata({wdata_q, pulse2_win.wdata, pulse1_win.wdata, lut_win.wdata}),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .commit_state(u_commit.commit_state_q),
    .commit_start(car_cfg.commit_start),
    .shadow(256'({car_enable_q, car_freq_q, car_gain_q, cfr_enable_q, cfr_thresh_q, gain_out_q})),
    .clear_counters(clear_counters),
    .underflow_count(underflow_count_q),
    .paddr(paddr),
    .pwdata(pwdata),
    .irq_event(irq_event),
    .underflow(underflow),
    .frame_edge(u_commit.frame_edge),
    .commit_write(u_commit.commit_write),
    .guard_mute(guard_cfg.mute),
    .guard_release(guard_cfg.release_mute)
);
