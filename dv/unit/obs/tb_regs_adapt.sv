module tb_regs_adapt;

  import hmp_pkg::*;

  localparam int unsigned NUM_CARRIERS = 2;
  localparam int unsigned MEM_DEPTH = 4;
  localparam int unsigned LUT_ENTRIES = 32;
  localparam int unsigned NUM_CPG = 4;
  localparam int unsigned CAPTURE_LEN = 1024;
  localparam int unsigned WINDOW_DELAY = 3;
  // the register file counts from its own reset leaves, a cycle after rst_n
  localparam int unsigned LEAF_DELAY = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // apb
  logic [15:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic frame_strobe = 1'b0;

  // transmit units idle
  wire [1:0] underflow = '0;
  wire [1:0] cfr_clip = '0;
  wire [1:0] table_error = '0;
  wire [1:0] table_valid = '0;
  wire dpd_stale = 1'b0;
  wire dpd_active_valid = 1'b1;
  wire [1:0] dpd_saturated = '0;
  wire dpd_commit_done = 1'b0;
  wire dpd_swap_mark = 1'b0;
  wire dpd_out_valid = rst_n;
  wire guard_trip = 1'b0;
  wire guard_hist_done = 1'b0;
  wire guard_hist_busy = 1'b0;
  wire [31:0] guard_count = '0;

  `include "tb_regs_dut.svh"

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $display("error at cycle %0d: %s", cycle, message);
  endtask

  // window owners answer after a fixed delay with the address in the data
  for (genvar port = 0; port < 3; port++) begin : g_owner
    int count;
    logic req;
    logic [WIN_ADDR_WIDTH-1:0] addr;
    logic ack;
    assign req  = (port == 0) ? coef_win.req : (port == 1) ? cap_win.req : gram_win.req;
    assign addr = (port == 0) ? coef_win.addr : (port == 1) ? cap_win.addr : gram_win.addr;
    always @(posedge clk) begin
      if (!req || ack) count <= 0;
      else count <= count + 1;
    end
    assign ack = req && count == WINDOW_DELAY;
  end
  assign coef_win.ack = g_owner[0].ack;
  assign coef_win.err = 1'b0;
  assign coef_win.rdata = coef_win.ack ? {18'h1, coef_win.addr} : '0;
  assign cap_win.ack = g_owner[1].ack;
  assign cap_win.err = 1'b0;
  assign cap_win.rdata = cap_win.ack ? {18'h2, cap_win.addr} : '0;
  assign gram_win.ack = g_owner[2].ack;
  assign gram_win.err = 1'b0;
  assign gram_win.rdata = gram_win.ack ? {18'h3, gram_win.addr} : '0;

  // the sequencer's busy flags follow its commands
  always @(posedge clk) begin
    if (!rst_n) begin
      adapt_busy <= 1'b0;
      build_busy <= 1'b0;
    end else if (adapt_cfg.abort) begin
      adapt_busy <= 1'b0;
      build_busy <= 1'b0;
    end else begin
      if (adapt_cfg.adapt_start) adapt_busy <= 1'b1;
      if (adapt_cfg.build_start) build_busy <= 1'b1;
    end
  end

  // command pulses seen by the sequencer
  int adapt_starts = 0;
  int build_starts = 0;
  int aborts = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (adapt_cfg.adapt_start) adapt_starts++;
      if (adapt_cfg.build_start) build_starts++;
      if (adapt_cfg.abort) aborts++;
    end
  end

  // one apb transfer, returns the data and the error and leaves its wait states here
  int last_waits;

  task automatic apb(logic write, logic [15:0] address, logic [31:0] data, output logic [31:0] rdata,
                     output logic error);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    #1;
    while (!pready && waited < 20) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (!pready) fail($sformatf("no answer at 0x%h", address));
    last_waits = waited;
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic expect_read(logic [15:0] address, logic [31:0] value, string name);
    logic [31:0] data;
    logic error;
    apb(1'b0, address, '0, data, error);
    if (error || data != value) begin
      fail($sformatf("%s: read 0x%h error %0d, expected 0x%h", name, data, error, value));
    end
    if (last_waits != 1) fail($sformatf("%s: %0d wait states, expected 1", name, last_waits));
  endtask

  task automatic expect_write(logic [15:0] address, logic [31:0] value, logic refused, string name);
    logic [31:0] data;
    logic error;
    apb(1'b1, address, value, data, error);
    if (error != refused) fail($sformatf("%s: PSLVERR %0d, expected %0d", name, error, refused));
    if (last_waits != 1) fail($sformatf("%s: %0d wait states, expected 1", name, last_waits));
  endtask

  task automatic expect_window(logic [15:0] address, logic write, logic refused, logic [31:0] value,
                               string name);
    logic [31:0] data;
    logic error;
    apb(write, address, 32'h5A5A_0001, data, error);
    if (error != refused) fail($sformatf("%s: PSLVERR %0d, expected %0d", name, error, refused));
    if (!refused && !write && data != value)
      fail($sformatf("%s: read 0x%h, expected 0x%h", name, data, value));

    // a refusal answers after the decode, an owner's answer one cycle after it comes
    if (last_waits != (refused ? 1 : WINDOW_DELAY + 2))
      fail($sformatf("%s: %0d wait states", name, last_waits));
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic error;
    longint stamp;

    // sequencer results read back over apb
    iteration = 8'd3;
    capture_power = 28'h0ABCDEF;
    capture_peak = 28'h1234567;
    capture_sat = 16'd77;
    for (int slot = 0; slot < 7; slot++) begin
      cycles[slot] = 32'h1000 + slot;
    end
    align_delay = -8'sd5;
    align_frac = 16'sh1234;
    align_gain = 32'h0800_0FFF;
    n_first = 12'd9;
    n_last = 12'd1000;
    prescale = 20'h54321;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // reset values
    expect_read(REG_ADAPT_STATUS, 32'h0000_0300, "ADAPT_STATUS");
    expect_read(REG_OBS_DELAY, 32'h0, "OBS_DELAY");
    expect_read(REG_SETTLE, 32'h400, "SETTLE");
    expect_read(REG_RESTART_LIMIT, 32'h4, "RESTART_LIMIT");
    expect_read(REG_SOLVE_CTRL, 32'h10E, "SOLVE_CTRL");
    expect_read(REG_GAIN_BOUND, 32'h8000, "GAIN_BOUND");
    expect_read(REG_OBS_CTRL, 32'h110, "OBS_CTRL");
    expect_read(REG_SAT_LIMIT, 32'h8, "SAT_LIMIT");
    expect_read(REG_SILENT_LIMIT, 32'h10000, "SILENT_LIMIT");
    expect_read(REG_CAPTURE_TS, 32'h0, "CAPTURE_TS");
    expect_read(REG_RESTART_COUNT, 32'h0, "RESTART_COUNT");

    // status words of the units
    expect_read(REG_CAPTURE_POWER, 32'h0ABCDEF, "CAPTURE_POWER");
    expect_read(REG_CAPTURE_PEAK, 32'h1234567, "CAPTURE_PEAK");
    expect_read(REG_CAPTURE_SAT, 32'd77, "CAPTURE_SAT");
    expect_read(REG_ALIGN_DELAY, 32'h1234_00FB, "ALIGN_DELAY");
    expect_read(REG_ALIGN_GAIN, 32'h0800_0FFF, "ALIGN_GAIN");
    expect_read(REG_ALIGN_RANGE, {3'd0, 13'd1000, 3'd0, 13'd9}, "ALIGN_RANGE");
    expect_read(REG_PRESCALE, 32'h54321, "PRESCALE");
    for (int slot = 0; slot < 7; slot++) begin
      expect_read(16'(REG_CYCLES_WAIT + 4 * slot), 32'h1000 + slot, "CYCLES");
    end
    expect_write(REG_CYCLES_ITER, 32'h1, 1'b1, "CYCLES_ITER is read-only");
    expect_write(REG_CAPTURE_TS, 32'h1, 1'b1, "CAPTURE_TS is read-only");
    expect_window(16'h00FC, 1'b0, 1'b1, '0, "0x0FC is not mapped");

    // settings and their fields
    expect_write(REG_OBS_DELAY, 32'hFFFF_FFFF, 1'b0, "OBS_DELAY");
    expect_read(REG_OBS_DELAY, 32'hFFE, "OBS_DELAY field");
    expect_write(REG_SETTLE, 32'hFFFF_FFFF, 1'b0, "SETTLE");
    expect_read(REG_SETTLE, 32'hFFFFF, "SETTLE field");
    expect_write(REG_SOLVE_CTRL, 32'hFFFF_FFFF, 1'b0, "SOLVE_CTRL");
    expect_read(REG_SOLVE_CTRL, 32'h71F, "SOLVE_CTRL fields");
    expect_write(REG_OBS_CTRL, 32'hFFFF_FFFF, 1'b0, "OBS_CTRL");
    expect_read(REG_OBS_CTRL, 32'h11F, "OBS_CTRL fields");
    expect_write(REG_GAIN_BOUND, 32'hFFFF_FFFF, 1'b0, "GAIN_BOUND");
    expect_read(REG_GAIN_BOUND, 32'h3FFFF, "GAIN_BOUND field");
    expect_write(REG_SILENT_LIMIT, 32'hFFFF_FFFF, 1'b0, "SILENT_LIMIT");
    expect_read(REG_SILENT_LIMIT, 32'hFFFFFFF, "SILENT_LIMIT field");
    if (adapt_cfg.obs_delay != 12'hFFE || adapt_cfg.dc_shift != 5'h1F || !adapt_cfg.dc_enable) begin
      fail("settings not forwarded");
    end

    // dpd_ctrl refusals while idle
    expect_write(REG_DPD_CTRL, 1 << DPD_ADAPT_BIT, 1'b1, "ADAPT with ITER_COUNT zero");
    expect_write(REG_DPD_CTRL, (1 << DPD_ADAPT_BIT) | (1 << DPD_BUILD_BIT) | 32'h200, 1'b1,
                 "ADAPT and BUILD");
    expect_write(REG_DPD_CTRL, (1 << DPD_ADAPT_BIT) | (1 << DPD_ABORT_BIT) | 32'h200, 1'b1,
                 "ADAPT and ABORT");
    expect_write(REG_DPD_CTRL, (1 << DPD_LUT_SWAP_BIT) | (1 << DPD_BUILD_BIT), 1'b1, "LUT_SWAP and BUILD");
    if (adapt_starts != 0 || build_starts != 0 || aborts != 0) fail("a refused write raised a command");

    // accepted commands
    expect_write(REG_DPD_CTRL, 1 << DPD_BUILD_BIT, 1'b0, "BUILD");
    expect_write(REG_DPD_CTRL, 1 << DPD_ABORT_BIT, 1'b0, "ABORT alone");
    if (build_starts != 1 || aborts != 1) fail("BUILD or ABORT not forwarded");
    expect_write(REG_DPD_CTRL, (1 << DPD_ADAPT_BIT) | 32'h0300 | 32'h1234_0000, 1'b0, "ADAPT");
    if (adapt_starts != 1 || adapt_cfg.iter_count != 8'd3 || adapt_cfg.mu != 16'h1234) begin
      fail("ADAPT not forwarded with its settings");
    end

    // during a run
    if (!adapt_busy) fail("run not started");
    phase = PHASE_ACCUM;
    expect_read(REG_STATUS, 32'h108, "STATUS.ADAPT_BUSY");
    expect_read(REG_ADAPT_STATUS, 32'h0000_0304, "ADAPT_STATUS during a run");
    expect_write(REG_DPD_CTRL, (1 << DPD_ADAPT_BIT) | 32'h0100, 1'b1, "ADAPT during a run");
    expect_write(REG_DPD_CTRL, 1 << DPD_BUILD_BIT, 1'b1, "BUILD during a run");
    expect_write(REG_DPD_CTRL, 1 << DPD_LUT_SWAP_BIT, 1'b1, "LUT_SWAP during a run");
    expect_write(REG_SETTLE, 32'h5, 1'b1, "SETTLE during a run");
    expect_write(REG_SAT_LIMIT, 32'h5, 1'b1, "SAT_LIMIT during a run");
    expect_read(REG_SETTLE, 32'hFFFFF, "SETTLE kept");
    expect_write(WIN_LUT_BASE, 32'h4000, 1'b1, "LUT window during a run");
    expect_write(REG_DPD_CTRL, 32'h0009_0501, 1'b0, "ENABLE during a run");
    expect_read(REG_DPD_CTRL, 32'h1234_0301, "ITER_COUNT and MU kept during a run");
    expect_window(WIN_REF_CAPTURE_BASE + 16'd8, 1'b0, 1'b1, '0, "capture window during a run");
    expect_window(WIN_GRAM_BASE, 1'b0, 1'b1, '0, "Gram window during a run");
    expect_window(WIN_COEF_BASE + 16'h100, 1'b0, 1'b1, '0, "coefficient window during a run");
    expect_write(REG_DPD_CTRL, (1 << DPD_ABORT_BIT) | 1, 1'b0, "ABORT with ENABLE");
    if (aborts != 2 || adapt_busy) fail("ABORT during a run not forwarded");
    phase = PHASE_IDLE;

    // during a build
    expect_write(REG_DPD_CTRL, 1 << DPD_BUILD_BIT, 1'b0, "BUILD");
    phase = PHASE_BUILD;
    expect_read(REG_STATUS, 32'h208, "STATUS.BUILD_BUSY");
    expect_window(WIN_GRAM_BASE + 16'h1004, 1'b0, 1'b1, '0, "Gram window during a build");
    expect_window(WIN_COEF_BASE + 16'h100, 1'b1, 1'b1, '0, "coefficient write during a build");
    expect_window(WIN_OBS_CAPTURE_BASE + 16'd12, 1'b0, 1'b0, {18'h2, 2'b01, 12'd3},
                  "capture window during a build");
    expect_write(REG_DPD_CTRL, 1 << DPD_ABORT_BIT, 1'b0, "ABORT of the build");
    phase = PHASE_IDLE;

    // windows while idle
    expect_window(WIN_REF_CAPTURE_BASE + 16'd4 * 16'd1023, 1'b0, 1'b0, {18'h2, 2'b00, 12'd1023},
                  "last reference sample");
    expect_window(WIN_REF_CAPTURE_BASE + 16'd4 * 16'd1024, 1'b0, 1'b1, '0,
                  "reference sample beyond the capture");
    expect_window(WIN_OBS_CAPTURE_BASE, 1'b1, 1'b1, '0, "capture window write");
    expect_window(WIN_GRAM_BASE + 16'h2FFC, 1'b0, 1'b0, {18'h3, 2'b00, 2'd2, 10'h3FF}, "last Gram word");
    expect_window(16'hF000, 1'b0, 1'b1, '0, "beyond the Gram window");
    expect_window(WIN_GRAM_BASE, 1'b1, 1'b1, '0, "Gram window write");
    expect_window(WIN_COEF_BASE + 16'h100 + 16'd8 * 16'd31 + 16'd4, 1'b0, 1'b0, {
                  18'h1, 6'd0, 2'd1, 5'd31, 1'b1}, "last c_new coefficient");
    expect_window(WIN_COEF_BASE + 16'h100 + 16'd8, 1'b1, 1'b0, '0, "c_new write");
    expect_window(WIN_COEF_BASE + 16'd8, 1'b1, 1'b1, '0, "c_cur write");
    expect_window(WIN_COEF_BASE + 16'h200, 1'b1, 1'b1, '0, "c_ls write");
    expect_window(WIN_COEF_BASE + 16'h300, 1'b0, 1'b1, '0, "vector 3");
    expect_window(WIN_COEF_BASE + 16'h400, 1'b0, 1'b1, '0, "vector 4");

    // events, reason and counters
    reason = REJECT_PIVOT;
    expect_read(REG_DPD_STATUS, 32'h52, "DPD_STATUS.LAST_REJECT");
    pulse(adapt_reject);
    pulse(adapt_done);
    expect_read(REG_IRQ_STATUS, 32'h300, "IRQ_STATUS adaptation bits");
    expect_write(REG_IRQ_ENABLE, 32'h200, 1'b0, "IRQ_ENABLE");
    @(posedge clk);
    if (!irq) fail("irq for ADAPT_REJECT");
    expect_write(REG_IRQ_STATUS, 32'h300, 1'b0, "IRQ_STATUS clear");
    expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
    pulse(restart);
    pulse(restart);
    expect_read(REG_RESTART_COUNT, 32'd2, "RESTART_COUNT");
    expect_write(REG_CTRL, 1 << CTRL_CLEAR_COUNTERS_BIT, 1'b0, "CLEAR_COUNTERS");
    expect_read(REG_RESTART_COUNT, 32'd0, "RESTART_COUNT cleared");

    // capture stamp
    @(negedge clk);
    capture_start = 1'b1;
    stamp = 2 * (cycle - 3 - LEAF_DELAY);
    @(negedge clk);
    capture_start = 1'b0;
    apb(1'b0, REG_CAPTURE_TS, '0, data, error);
    if (error || longint'(data) != stamp) fail($sformatf("CAPTURE_TS %0d, expected %0d", data, stamp));

    if (errors == 0) begin
      $display("tb_regs_adapt: PASS");
      $finish;
    end else begin
      $fatal(1, "tb_regs_adapt: %0d errors", errors);
    end
  end

  initial begin
    #(64'd10_000_000);
    $fatal(1, "tb_regs_adapt: time-out");
  end

endmodule
