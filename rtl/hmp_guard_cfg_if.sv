interface hmp_guard_cfg_if (
    input logic clk,
    input logic rst_n
);

  // controls
  logic enable;
  logic mute;
  logic release_mute;
  logic [4:0] window_log2;
  logic [hmp_pkg::POWER_WIDTH-1:0] power_limit;
  logic [hmp_pkg::POWER_WIDTH-1:0] peak_limit;
  logic [15:0] peak_count;
  logic [14:0] ramp_step;
  logic hist_source;
  logic hist_start;
  logic [4:0] hist_shift;
  logic [hmp_pkg::HIST_COUNT_WIDTH-1:0] hist_len;
  logic clear_counters;
  logic [hmp_pkg::STAMP_WIDTH-1:0] sample_index;

  // status
  logic tripped;
  logic muted;
  logic ramping;
  logic unity;
  logic [2:0] cause;
  logic trip;
  logic hist_done;
  logic hist_busy;
  logic [hmp_pkg::STAMP_WIDTH-1:0] hist_stamp;
  logic [hmp_pkg::HIST_BINS-1:0][hmp_pkg::HIST_COUNT_WIDTH-1:0] hist_bins;
  logic [hmp_pkg::COUNT_WIDTH-1:0] trip_count;
  logic [hmp_pkg::COUNT_WIDTH-1:0] sat_count;
  logic [hmp_pkg::CFR_STAGES-1:0][hmp_pkg::COUNT_WIDTH-1:0] clip_count;

  modport regs(
      output enable,
      output mute,
      output release_mute,
      output window_log2,
      output power_limit,
      output peak_limit,
      output peak_count,
      output ramp_step,
      output hist_source,
      output hist_start,
      output hist_shift,
      output hist_len,
      output clear_counters,
      output sample_index,
      input tripped,
      input muted,
      input ramping,
      input unity,
      input cause,
      input trip,
      input hist_done,
      input hist_busy,
      input hist_stamp,
      input hist_bins,
      input trip_count,
      input sat_count,
      input clip_count
  );
  modport unit(
      input enable,
      input mute,
      input release_mute,
      input window_log2,
      input power_limit,
      input peak_limit,
      input peak_count,
      input ramp_step,
      input hist_source,
      input hist_start,
      input hist_shift,
      input hist_len,
      input clear_counters,
      input sample_index,
      output tripped,
      output muted,
      output ramping,
      output unity,
      output cause,
      output trip,
      output hist_done,
      output hist_busy,
      output hist_stamp,
      output hist_bins,
      output trip_count,
      output sat_count,
      output clip_count
  );

endinterface
