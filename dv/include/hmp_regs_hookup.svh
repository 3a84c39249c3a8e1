  hmp_car_cfg_if #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) car_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_cfr_cfg_if cfr1_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_cfr_cfg_if cfr2_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_dpd_cfg_if dpd_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_guard_cfg_if guard_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if lut_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if pulse1_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if pulse2_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_adapt_cfg_if adapt_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if coef_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if cap_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if gram_win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  hmp_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MEM_DEPTH(MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES),
      .NUM_CPG(NUM_CPG),
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .frame_strobe(frame_strobe),
      .car_cfg(car_cfg),
      .cfr1_cfg(cfr1_cfg),
      .cfr2_cfg(cfr2_cfg),
      .dpd_cfg(dpd_cfg),
      .guard_cfg(guard_cfg),
      .lut_win(lut_win),
      .pulse1_win(pulse1_win),
      .pulse2_win(pulse2_win),
      .adapt_cfg(adapt_cfg),
      .coef_win(coef_win),
      .cap_win(cap_win),
      .gram_win(gram_win)
  );
