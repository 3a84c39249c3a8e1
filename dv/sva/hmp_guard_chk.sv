module hmp_guard_chk (
    input logic clk,
    input logic rst_n,
    input logic [hmp_pkg::GAIN_FRAC:0] gain,
    input logic [14:0] ramp_step,
    input logic gain_valid,
    input logic dac_valid,
    input logic pa_mute,
    input logic clear_counters,
    input logic [hmp_pkg::COUNT_WIDTH-1:0] trip_count,
    input logic [hmp_pkg::COUNT_WIDTH-1:0] sat_count,
    input logic [hmp_pkg::CFR_STAGES-1:0][hmp_pkg::COUNT_WIDTH-1:0] clip_count
);

  logic [hmp_pkg::GAIN_FRAC:0] gain_previous_q;
  logic [14:0] ramp_step_previous_q;
  logic [hmp_pkg::GAIN_FRAC:0] gain_step;

  always_ff @(posedge clk) begin
    gain_previous_q <= gain;
    ramp_step_previous_q <= ramp_step;
  end

  assign gain_step = gain > gain_previous_q ? gain - gain_previous_q : gain_previous_q - gain;

  // gain range and ramp
  assert property (@(posedge clk) disable iff (!rst_n) gain <= (hmp_pkg::GAIN_FRAC + 1)'(hmp_pkg::UNITY_GAIN));
  assert property (@(posedge clk) disable iff (!rst_n) gain_valid |=> 15'(gain_step) <= ramp_step_previous_q);
  assert property (@(posedge clk) disable iff (!rst_n) !gain_valid |=> $stable(gain));

  // mute only on silent pairs, gain taken two cycles before the dac register
  assert property (@(posedge clk) !rst_n |-> pa_mute);
  assert property (@(posedge clk) disable iff (!rst_n) pa_mute && dac_valid |-> $past(
      gain, 2
  ) == '0);

  // counters
  assert property (@(posedge clk) disable iff (!rst_n) !clear_counters |=> trip_count >= $past(
      trip_count
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !clear_counters |=> sat_count >= $past(
      sat_count
  ));
  for (genvar stage = 0; stage < hmp_pkg::CFR_STAGES; stage++) begin : g_clip
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_counters |=> clip_count[stage] >= $past(
        clip_count[stage]
    ));
  end

endmodule

bind hmp_guard hmp_guard_chk u_guard_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gain(gain_q),
    .ramp_step(cfg.ramp_step),
    .gain_valid(stage_valid_q[DECISION_DEPTH]),
    .dac_valid(dac_valid),
    .pa_mute(pa_mute),
    .clear_counters(cfg.clear_counters),
    .trip_count(trip_count_q),
    .sat_count(sat_count_q),
    .clip_count(clip_count_q)
);
