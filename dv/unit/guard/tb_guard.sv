module tb_guard (
    input logic clk,
    input logic rst_n,

    // predistorter output and stage-2 output
    input logic in_valid,
    input logic [63:0] in_data,
    input logic cfr_valid,
    input logic [63:0] cfr_data,

    // controls
    input logic cfg_enable,
    input logic cfg_mute,
    input logic cfg_release_mute,
    input logic [4:0] cfg_window_log2,
    input logic [30:0] cfg_power_limit,
    input logic [30:0] cfg_peak_limit,
    input logic [15:0] cfg_peak_count,
    input logic [14:0] cfg_ramp_step,
    input logic cfg_hist_source,
    input logic cfg_hist_start,
    input logic [4:0] cfg_hist_shift,
    input logic [23:0] cfg_hist_len,
    input logic cfg_clear_counters,
    input logic [31:0] cfg_sample_index,

    // events counted by the guard
    input logic [1:0] cfr_clip,
    input logic [1:0] dpd_saturated,

    // status
    output logic cfg_tripped,
    output logic cfg_muted,
    output logic cfg_ramping,
    output logic cfg_unity,
    output logic [2:0] cfg_cause,
    output logic cfg_trip,
    output logic cfg_hist_done,
    output logic cfg_hist_busy,
    output logic [31:0] cfg_hist_stamp,
    output logic [767:0] cfg_hist_bins,
    output logic [31:0] cfg_trip_count,
    output logic [31:0] cfg_sat_count,
    output logic [63:0] cfg_clip_count,

    // ports
    output logic [63:0] dac_data,
    output logic dac_valid,
    output logic pa_mute
);

  hmp_iq_if #(
      .LANES(hmp_pkg::LANES)
  ) in_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_iq_if #(
      .LANES(hmp_pkg::LANES)
  ) cfr_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_guard_cfg_if cfg (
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

  // streams
  assign in_stream.valid = in_valid;
  assign in_stream.data = in_data;
  assign in_stream.mark = 1'b0;
  assign cfr_stream.valid = cfr_valid;
  assign cfr_stream.data = cfr_data;
  assign cfr_stream.mark = 1'b0;

  // controls
  assign cfg.enable = cfg_enable;
  assign cfg.mute = cfg_mute;
  assign cfg.release_mute = cfg_release_mute;
  assign cfg.window_log2 = cfg_window_log2;
  assign cfg.power_limit = cfg_power_limit;
  assign cfg.peak_limit = cfg_peak_limit;
  assign cfg.peak_count = cfg_peak_count;
  assign cfg.ramp_step = cfg_ramp_step;
  assign cfg.hist_source = cfg_hist_source;
  assign cfg.hist_start = cfg_hist_start;
  assign cfg.hist_shift = cfg_hist_shift;
  assign cfg.hist_len = cfg_hist_len;
  assign cfg.clear_counters = cfg_clear_counters;
  assign cfg.sample_index = cfg_sample_index;

  // status
  assign cfg_tripped = cfg.tripped;
  assign cfg_muted = cfg.muted;
  assign cfg_ramping = cfg.ramping;
  assign cfg_unity = cfg.unity;
  assign cfg_cause = cfg.cause;
  assign cfg_trip = cfg.trip;
  assign cfg_hist_done = cfg.hist_done;
  assign cfg_hist_busy = cfg.hist_busy;
  assign cfg_hist_stamp = cfg.hist_stamp;
  assign cfg_hist_bins = cfg.hist_bins;
  assign cfg_trip_count = cfg.trip_count;
  assign cfg_sat_count = cfg.sat_count;
  assign cfg_clip_count = cfg.clip_count;

  // events from the other units
  assign cfr1_cfg.enable = 1'b0;
  assign cfr1_cfg.thresh = '0;
  assign cfr1_cfg.clip = cfr_clip[0];
  assign cfr1_cfg.table_error = 1'b0;
  assign cfr1_cfg.table_valid = 1'b0;
  assign cfr2_cfg.enable = 1'b0;
  assign cfr2_cfg.thresh = '0;
  assign cfr2_cfg.clip = cfr_clip[1];
  assign cfr2_cfg.table_error = 1'b0;
  assign cfr2_cfg.table_valid = 1'b0;
  assign dpd_cfg.saturated = dpd_saturated;

  hmp_guard dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(in_stream),
      .cfr_out(cfr_stream),
      .cfg(cfg),
      .cfr1_cfg(cfr1_cfg),
      .cfr2_cfg(cfr2_cfg),
      .dpd_cfg(dpd_cfg),
      .dac_data(dac_data),
      .dac_valid(dac_valid),
      .pa_mute(pa_mute)
  );

endmodule
