module hmp_regs_commit #(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic frame_strobe,

    // register writes
    input logic reg_write,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] wdata,
    input logic sel_ctrl,
    input logic sel_car_enable,
    input logic sel_car0_freq,
    input logic sel_car1_freq,
    input logic sel_car0_gain,
    input logic sel_car1_gain,
    input logic sel_cfr_ctrl,
    input logic sel_cfr1_thresh,
    input logic sel_cfr2_thresh,
    input logic sel_dpd_gout,

    // commit sequence
    input  logic commit_done,
    output logic commit_armed,
    output logic commit_in_flight,
    output logic commit_start_q,

    // committed shadows
    output logic [1:0] car_enable_q,
    output logic [1:0][hmp_pkg::PHASE_WIDTH-1:0] car_freq_q,
    output logic [1:0][hmp_pkg::SAMPLE_WIDTH-1:0] car_gain_q,
    output logic [hmp_pkg::CFR_STAGES-1:0] cfr_enable_q,
    output logic [hmp_pkg::CFR_STAGES-1:0][hmp_pkg::THRESH_WIDTH-1:0] cfr_thresh_q,
    output logic [hmp_pkg::SAMPLE_WIDTH-1:0] gain_out_q
);

  import hmp_pkg::*;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_ARMED,
    COMMIT_IN_FLIGHT
  } commit_state_e;

  localparam logic [SAMPLE_WIDTH-1:0] GAIN_RESET = SAMPLE_WIDTH'(UNITY_GAIN);
  localparam logic [THRESH_WIDTH-1:0] THRESH_RESET = '1;

  commit_state_e commit_state_q;
  logic frame_strobe_q;
  logic frame_edge;
  logic commit_write;
  logic [1:0] car_enable_mask;

  // commit sequence
  assign frame_edge = frame_strobe && !frame_strobe_q;
  assign commit_write = reg_write && sel_ctrl && wdata[CTRL_COMMIT_BIT];
  assign commit_armed = commit_state_q == COMMIT_ARMED;
  assign commit_in_flight = commit_state_q == COMMIT_IN_FLIGHT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
      frame_strobe_q <= 1'b0;
      commit_start_q <= 1'b0;
    end else begin
      frame_strobe_q <= frame_strobe;
      commit_start_q <= 1'b0;
      unique case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_write) begin
            commit_state_q <= COMMIT_ARMED;
          end
        end
        COMMIT_ARMED: begin
          if (frame_edge) begin
            commit_state_q <= COMMIT_IN_FLIGHT;
            commit_start_q <= 1'b1;
          end
        end
        COMMIT_IN_FLIGHT: begin
          if (commit_done) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        default: commit_state_q <= COMMIT_IDLE;
      endcase
    end
  end

  // committed shadows
  assign car_enable_mask = NUM_CARRIERS > 1 ? 2'b11 : 2'b01;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      car_enable_q <= '0;
      cfr_enable_q <= '0;
    end else if (reg_write) begin
      if (sel_car_enable) begin
        car_enable_q <= wdata[1:0] & car_enable_mask;
      end
      if (sel_cfr_ctrl) begin
        cfr_enable_q <= wdata[CFR_STAGES-1:0];
      end
    end
  end


  // wide shadows, each on its own gated clock
  hmp_regs_field #(
      .WIDTH(PHASE_WIDTH)
  ) u_car0_freq (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_car0_freq),
      .data (wdata[PHASE_WIDTH-1:0]),
      .value(car_freq_q[0])
  );

  hmp_regs_field #(
      .WIDTH(PHASE_WIDTH)
  ) u_car1_freq (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_car1_freq),
      .data (wdata[PHASE_WIDTH-1:0]),
      .value(car_freq_q[1])
  );

  hmp_regs_field #(
      .WIDTH(SAMPLE_WIDTH),
      .RESET(GAIN_RESET)
  ) u_car0_gain (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_car0_gain),
      .data (wdata[SAMPLE_WIDTH-1:0]),
      .value(car_gain_q[0])
  );

  hmp_regs_field #(
      .WIDTH(SAMPLE_WIDTH),
      .RESET(GAIN_RESET)
  ) u_car1_gain (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_car1_gain),
      .data (wdata[SAMPLE_WIDTH-1:0]),
      .value(car_gain_q[1])
  );

  hmp_regs_field #(
      .WIDTH(THRESH_WIDTH),
      .RESET(THRESH_RESET)
  ) u_cfr1_thresh (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_cfr1_thresh),
      .data (wdata[THRESH_WIDTH-1:0]),
      .value(cfr_thresh_q[0])
  );

  hmp_regs_field #(
      .WIDTH(THRESH_WIDTH),
      .RESET(THRESH_RESET)
  ) u_cfr2_thresh (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_cfr2_thresh),
      .data (wdata[THRESH_WIDTH-1:0]),
      .value(cfr_thresh_q[1])
  );

  hmp_regs_field #(
      .WIDTH(SAMPLE_WIDTH),
      .RESET(GAIN_RESET)
  ) u_gain_out (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && sel_dpd_gout),
      .data (wdata[SAMPLE_WIDTH-1:0]),
      .value(gain_out_q)
  );

endmodule
