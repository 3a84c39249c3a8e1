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
    input logic [hmp_pkg::CFR_STAGES-1:0][hmp_pkg::COUNT_WIDTH-1:0] clip_count,

    // trips, counted events and the histogram
    input logic power_hit,
    input logic peak_hit,
    input logic tripped,
    input logic release_now,
    input logic counted_trip,
    input logic [2:0] cause,
    input logic [1:0] saturated,
    input logic [hmp_pkg::CFR_STAGES-1:0] clip,
    input logic hist_start,
    input logic hist_busy,
    input logic [hmp_pkg::HIST_BINS-1:0][hmp_pkg::HIST_COUNT_WIDTH-1:0] hist_bins,
    input logic [4:0] act_pairs,
    input logic unity,
    input logic ramping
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

  // trips that meet
  assert property (@(posedge clk) disable iff (!rst_n) tripped && !release_now |-> !counted_trip);
  assert property (@(posedge clk) disable iff (!rst_n)
      power_hit && peak_hit && !tripped && !release_now |=> tripped && cause[1:0] == 2'b11);
  assert property (@(posedge clk) disable iff (!rst_n) release_now |=> !tripped && cause == '0);
  assert property (@(posedge clk) disable iff (!rst_n) counted_trip |-> !tripped);

  // pairs between the stage-2 output and the guard input
  assert property (@(posedge clk) disable iff (!rst_n) act_pairs <= 5'(hmp_pkg::ACT_LATENCY));

  // a histogram start always clears the bins, busy or not
  assert property (@(posedge clk) disable iff (!rst_n) hist_start |=> hist_busy && hist_bins == '0);

  // a clear and an event in the same cycle leave the count of that cycle
  assert property (@(posedge clk) disable iff (!rst_n) clear_counters |=> trip_count == 32'($past(
      counted_trip
  )));
  assert property (@(posedge clk) disable iff (!rst_n) clear_counters |=> sat_count == 32'($past(
      saturated[0]
  )) + 32'($past(
      saturated[1]
  )));
  for (genvar stage = 0; stage < hmp_pkg::CFR_STAGES; stage++) begin : g_clear
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_counters |=> clip_count[stage] == 32'($past(
        clip[stage]
    )));
  end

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

  // The gain falls only on the ramp to mute, which pairs that entered up to a RELEASE finish,
  // and pa_mute is high only at zero gain while tripped.
  logic [5:0] released_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= '0;
    end else begin
      released_q <= {released_q[4:0], release_now};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && gain < $past(
      gain
  ) |-> tripped || released_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) pa_mute |-> gain == '0 && tripped);

  // registered status flags match the gain and trip state they describe
  assert property (@(posedge clk) disable iff (!rst_n)
      unity == (!tripped && gain == (hmp_pkg::GAIN_FRAC + 1)'(hmp_pkg::UNITY_GAIN)));
  assert property (@(posedge clk) disable iff (!rst_n)
      ramping == (tripped ? gain != '0 : gain != (hmp_pkg::GAIN_FRAC + 1)'(hmp_pkg::UNITY_GAIN)));

endmodule

bind hmp_guard hmp_guard_chk u_guard_chk (
    .clk(clk),
    .rst_n(stream_rst_n),
    .gain(gain_q),
    .ramp_step(cfg.ramp_step),
    .gain_valid(stage_valid_q[DECISION_DEPTH]),
    .dac_valid(dac_valid),
    .pa_mute(pa_mute),
    .clear_counters(cfg.clear_counters),
    .trip_count(trip_count_q),
    .sat_count(sat_count_q),
    .clip_count(clip_count_q),
    .power_hit(power_hit),
    .peak_hit(peak_hit),
    .tripped(tripped_q),
    .release_now(release_now),
    .counted_trip(counted_trip),
    .cause(cause_q),
    .saturated(dpd_cfg.saturated),
    .clip(clip),
    .hist_start(cfg.hist_start),
    .hist_busy(hist_busy_q),
    .hist_bins(bins_q),
    .act_pairs(5'(act_pairs_q)),
    .unity(cfg.unity),
    .ramping(cfg.ramping)
);
