module hmp_guard_cov (
    input logic clk,
    input logic rst_n,
    input logic mute,
    input logic release_mute,
    input logic hist_source,
    input logic hist_start,
    input logic tripped,
    input logic ramping,
    input logic unity,
    input logic [2:0] cause,
    input logic hist_done,
    input logic hist_busy
);

  typedef enum int unsigned {
    STATE_UNITY,
    STATE_RAMP_DOWN,
    STATE_MUTED,
    STATE_RAMP_UP
  } state_e;

  // -Wall reports the members that verilator adds to every covergroup, and each sample()
  // argument as hiding itself
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_guard_trip with function sample (
      logic [2:0] why,
      state_e earlier
  );
    cp_cause: coverpoint why {
      bins power = {3'b001};
      bins peak = {3'b010};
      bins power_and_peak = {3'b011};
      bins firmware = {3'b100};
    }
    cp_state: coverpoint earlier {
      bins from_unity = {STATE_UNITY};
      bins from_ramp_up = {STATE_RAMP_UP};
    }
    x_cause_state: cross cp_cause, cp_state;
  endgroup

  // RELEASE and MUTE in every ramp state, and the causes that RELEASE clears
  covergroup cg_guard_control with function sample (
      bit is_release,
      state_e now,
      logic [2:0] why
  );
    cp_command: coverpoint is_release {
      bins mute = {0};
      bins release_mute = {1};
    }
    cp_state: coverpoint now {
      bins unity = {STATE_UNITY};
      bins ramp_down = {STATE_RAMP_DOWN};
      bins muted = {STATE_MUTED};
      bins ramp_up = {STATE_RAMP_UP};
    }
    cp_cleared: coverpoint why iff (is_release) {
      bins none = {3'b000};
      bins power = {3'b001};
      bins peak = {3'b010};
      bins power_and_peak = {3'b011};
      bins firmware = {3'b100};
      bins firmware_and_power = {3'b101};
      bins firmware_and_peak = {3'b110};
      bins all = {3'b111};
    }
    x_command_state: cross cp_command, cp_state;
  endgroup

  covergroup cg_guard_hist with function sample (
      bit source,
      bit busy,
      bit done
  );
    cp_source: coverpoint source {
      bins cfr_output = {0};
      bins dac_output = {1};
    }
    cp_event: coverpoint {done, busy} {
      bins start_idle = {2'b00};
      bins restart_busy = {2'b01};
      bins done = {2'b10};
    }
    x_source_event: cross cp_source, cp_event;
  endgroup

  cg_guard_trip trip_cg = new();
  cg_guard_control control_cg = new();
  cg_guard_hist hist_cg = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  state_e state;
  logic tripped_previous;
  state_e state_previous;
  logic hist_source_active;

  always_comb begin
    if (tripped) begin
      state = ramping ? STATE_RAMP_DOWN : STATE_MUTED;
    end else begin
      state = unity ? STATE_UNITY : STATE_RAMP_UP;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tripped_previous <= 1'b0;
      state_previous <= STATE_UNITY;
      hist_source_active <= 1'b0;
    end else begin
      tripped_previous <= tripped;
      state_previous <= state;
      if (hist_start) begin
        hist_source_active <= hist_source;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (tripped && !tripped_previous) begin
        trip_cg.sample(cause, state_previous);
      end
      if (mute || release_mute) begin
        control_cg.sample(release_mute, state, cause);
      end
      if (hist_start) begin
        hist_cg.sample(hist_source, hist_busy, 1'b0);
      end
      if (hist_done) begin
        hist_cg.sample(hist_source_active, 1'b0, 1'b1);
      end
    end
  end

endmodule

bind hmp_guard hmp_guard_cov u_guard_cov (
    .clk(clk),
    .rst_n(stream_rst_n),
    .mute(cfg.mute),
    .release_mute(cfg.release_mute),
    .hist_source(cfg.hist_source),
    .hist_start(cfg.hist_start),
    .tripped(cfg.tripped),
    .ramping(cfg.ramping),
    .unity(cfg.unity),
    .cause(cfg.cause),
    .hist_done(cfg.hist_done),
    .hist_busy(cfg.hist_busy)
);
