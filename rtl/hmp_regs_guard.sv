module hmp_regs_guard #(
    localparam int unsigned PEAK_COUNT_WIDTH = 16,
    localparam int unsigned RAMP_STEP_WIDTH  = 15
) (
    input logic clk,
    input logic rst_n,

    // register writes
    input logic reg_write,
    input logic reg_accept,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] wdata,
    input logic sel_guard_ctrl,
    input logic sel_power_limit,
    input logic sel_peak_limit,
    input logic sel_peak_count,
    input logic sel_ramp_step,
    input logic sel_hist_ctrl,
    input logic sel_hist_len,

    // guard and histogram settings
    output logic guard_enable_q,
    output logic [4:0] window_log2_q,
    output logic [hmp_pkg::POWER_WIDTH-1:0] power_limit_q,
    output logic [hmp_pkg::POWER_WIDTH-1:0] peak_limit_q,
    output logic [PEAK_COUNT_WIDTH-1:0] peak_count_q,
    output logic [RAMP_STEP_WIDTH-1:0] ramp_step_q,
    output logic [4:0] hist_shift_q,
    output logic hist_source_q,
    output logic [hmp_pkg::HIST_COUNT_WIDTH-1:0] hist_len_q,

    // action strobes
    output logic guard_mute_q,
    output logic guard_release_q,
    output logic hist_start_q
);

  import hmp_pkg::*;

  localparam logic [POWER_WIDTH-1:0] LIMIT_RESET = '1;
  localparam logic [RAMP_STEP_WIDTH-1:0] RAMP_STEP_RESET = RAMP_STEP_WIDTH'('h100);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_enable_q <= 1'b0;
      window_log2_q  <= '0;
      hist_shift_q   <= '0;
      hist_source_q  <= 1'b0;
    end else if (reg_write) begin
      if (sel_guard_ctrl) begin
        guard_enable_q <= wdata[GUARD_ENABLE_BIT];
        window_log2_q  <= wdata[12:8];
      end
      if (sel_hist_ctrl) begin
        hist_shift_q  <= wdata[4:0];
        hist_source_q <= wdata[HIST_SRC_BIT];
      end
    end
  end

  // action strobes, registered from the decode so they are high in the completing cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_mute_q    <= 1'b0;
      guard_release_q <= 1'b0;
      hist_start_q    <= 1'b0;
    end else begin
      guard_mute_q    <= reg_accept && sel_guard_ctrl && wdata[GUARD_MUTE_BIT];
      guard_release_q <= reg_accept && sel_guard_ctrl && wdata[GUARD_RELEASE_BIT];
      hist_start_q    <= reg_accept && sel_guard_ctrl && wdata[GUARD_HIST_START_BIT];
    end
  end

  // limits, each on its own gated clock
  hmp_regs_field #(
      .WIDTH(POWER_WIDTH),
      .RESET(LIMIT_RESET)
  ) u_power_limit (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_power_limit),
      .data (wdata[POWER_WIDTH-1:0]),
      .value(power_limit_q)
  );

  hmp_regs_field #(
      .WIDTH(POWER_WIDTH),
      .RESET(LIMIT_RESET)
  ) u_peak_limit (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_peak_limit),
      .data (wdata[POWER_WIDTH-1:0]),
      .value(peak_limit_q)
  );

  hmp_regs_field #(
      .WIDTH(PEAK_COUNT_WIDTH)
  ) u_peak_count (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_peak_count),
      .data (wdata[PEAK_COUNT_WIDTH-1:0]),
      .value(peak_count_q)
  );

  hmp_regs_field #(
      .WIDTH(RAMP_STEP_WIDTH),
      .RESET(RAMP_STEP_RESET)
  ) u_ramp_step (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_ramp_step),
      .data (wdata[RAMP_STEP_WIDTH-1:0]),
      .value(ramp_step_q)
  );

  hmp_regs_field #(
      .WIDTH(HIST_COUNT_WIDTH)
  ) u_hist_len (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_hist_len),
      .data (wdata[HIST_COUNT_WIDTH-1:0]),
      .value(hist_len_q)
  );

endmodule
