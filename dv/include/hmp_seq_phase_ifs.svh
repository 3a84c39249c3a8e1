  hmp_phase_if align_phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_phase_if gram_phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_phase_if solve_phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_phase_if build_phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
