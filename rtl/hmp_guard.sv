module hmp_guard (
    input logic clk,
    input logic rst_n,

    hmp_iq_if.sink in,
    hmp_iq_if.monitor cfr_out,
    hmp_guard_cfg_if.unit cfg,
    hmp_cfr_cfg_if.monitor cfr1_cfg,
    hmp_cfr_cfg_if.monitor cfr2_cfg,
    hmp_dpd_cfg_if.monitor dpd_cfg,

    output logic [2*hmp_pkg::IQ_WIDTH-1:0] dac_data,
    output logic dac_valid,
    output logic pa_mute
);

  import hmp_pkg::*;

  // measurement stages ahead of the gain stage, so that the trip decision of
  // a pair is known when that pair takes its gain
  localparam int unsigned DECISION_DEPTH = 6;
  localparam int unsigned GUARD_LATENCY = DECISION_DEPTH + 2;
  localparam int unsigned GAIN_WIDTH = GAIN_FRAC + 1;
  localparam int unsigned SAMPLE_POWER_WIDTH = POWER_WIDTH + 1;
  localparam int unsigned PAIR_POWER_WIDTH = SAMPLE_POWER_WIDTH + 1;
  localparam int unsigned MAX_WINDOW_LOG2 = 20;
  localparam int unsigned POSITION_WIDTH = MAX_WINDOW_LOG2 - 1;
  localparam int unsigned SUM_LOW_WIDTH = 32;
  localparam int unsigned SUM_HIGH_WIDTH = 20;
  localparam int unsigned SUM_WIDTH = SUM_LOW_WIDTH + SUM_HIGH_WIDTH;
  localparam int unsigned MEAN_WIDTH = POWER_WIDTH + 1;
  localparam int unsigned PEAK_TOTAL_WIDTH = MAX_WINDOW_LOG2 + 1;
  localparam int unsigned BIN_WIDTH = 5;
  localparam int unsigned CAUSE_POWER = 0;
  localparam int unsigned CAUSE_PEAK = 1;
  localparam int unsigned CAUSE_FIRMWARE = 2;
  localparam logic [GAIN_WIDTH-1:0] GAIN_UNITY = GAIN_WIDTH'(UNITY_GAIN);
  localparam logic signed [SAMPLE_WIDTH-1:0] SAMPLE_MIN = -SAMPLE_WIDTH'((1 << (SAMPLE_WIDTH - 1)) - 1);
  localparam int unsigned ROUNDED_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned FLIGHT_WIDTH = $clog2(ACT_LATENCY + 1);
  localparam int unsigned GUARD_PAIRS_WIDTH = $clog2(GUARD_LATENCY + 1);
  localparam int unsigned OFFSET_WIDTH = FLIGHT_WIDTH + GUARD_PAIRS_WIDTH + 2;

  // reset leaves: stream, trip state and counters, then the histogram in two halves
  localparam int unsigned LEAF_STREAM = 0;
  localparam int unsigned LEAF_HIST = 1;
  localparam int unsigned LEAF_BINS_HIGH = 2;
  localparam int unsigned RESET_LEAVES = 3;
  localparam int unsigned BINS_LOW = HIST_BINS / 2;

  typedef logic [SAMPLE_POWER_WIDTH-1:0] power_t;

  // |v|^2 from the ones' complement c of a negative v, (c + 1)^2 = c^2 + 2c + 1, so no
  // negation sits ahead of the square
  function automatic power_t sample_square(sample_t value);
    logic [SAMPLE_WIDTH-1:0] folded;
    folded = value ^ {SAMPLE_WIDTH{value[SAMPLE_WIDTH-1]}};
    return power_t'(fold_square(folded)) + (value[SAMPLE_WIDTH-1] ? power_t'({folded, 1'b1}) : '0);
  endfunction

  // a saturating count takes at most two a clock, so only its top values limit the increment
  function automatic logic [1:0] count_room(logic [HIST_COUNT_WIDTH-1:0] count,
                                            logic [1:0] increment);
    if (&count[HIST_COUNT_WIDTH-1:1]) begin
      return count[0] ? 2'd0 : {1'b0, |increment};
    end
    return increment;
  endfunction

  function automatic logic [COUNT_WIDTH-1:0] count_add(logic [COUNT_WIDTH-1:0] count,
                                                       logic [1:0] increment);
    logic [1:0] room;
    room = increment;
    if (&count[COUNT_WIDTH-1:1]) begin
      room = count[0] ? 2'd0 : {1'b0, |increment};
    end
    return count + COUNT_WIDTH'(room);
  endfunction

  logic [RESET_LEAVES-1:0] leaf_rst_n;
  logic stream_rst_n;
  logic hist_rst_n;

  // window size
  logic [4:0] window_log2;
  logic [POSITION_WIDTH-1:0] last_position;

  // stream delay to the gain stage
  logic [DECISION_DEPTH:1] stage_valid_q;
  iq_t [DECISION_DEPTH:1][LANES-1:0] stage_data_q;
  logic [DECISION_DEPTH:1] stage_tag_q;
  logic flush;
  logic release_now;
  logic [DECISION_DEPTH-1:1] before_release_q;
  logic release_falling;

  // measurement
  power_t [LANES-1:0][1:0] square_q;
  power_t [LANES-1:0] sample_power;
  logic [PAIR_POWER_WIDTH-1:0] pair_sum;
  logic [PAIR_POWER_WIDTH-1:0] pair_power_q;
  logic [1:0] pair_peaks;
  logic [1:0] pair_peaks_q;
  logic [POSITION_WIDTH-1:0] position_q;
  logic window_first;
  logic window_last;
  logic window_start_q;
  logic window_end_q;
  logic [SUM_LOW_WIDTH-1:0] sum_low_q;
  logic [1:0] sum_carry_q;
  logic [SUM_LOW_WIDTH:0] sum_low_next;
  logic [PEAK_TOTAL_WIDTH-1:0] peak_total_q;
  logic [SUM_HIGH_WIDTH-1:0] sum_high_q;
  logic [SUM_HIGH_WIDTH-1:0] sum_high_next;
  logic [SUM_WIDTH-1:0] window_sum;
  logic [SUM_WIDTH-1:0] window_mean;
  logic power_over;
  logic power_over_q;
  logic peak_over;
  logic peak_exceeded_q;
  logic peak_first_q;
  logic power_trip_q;
  logic peak_trip_q;

  // trip state and gain
  logic power_hit;
  logic peak_hit;
  logic [2:0] new_cause;
  logic tripped_q;
  logic tripped_next;
  logic [2:0] cause_q;
  logic trip_now;
  logic counted_trip;
  logic trip_q;
  logic [GAIN_WIDTH-1:0] gain_q;
  logic [GAIN_WIDTH-1:0] gain_next;
  logic ramping_q;
  logic unity_q;
  logic [GAIN_WIDTH-1:0] gain_down;
  logic [GAIN_WIDTH:0] gain_up_sum;
  logic [GAIN_WIDTH-1:0] gain_up;
  logic product_valid_q;
  logic product_zero_q;
  logic pa_mute_q;
  iq_t [LANES-1:0] dac_q;
  logic dac_valid_q;

  // histogram
  logic hist_valid;
  iq_t [LANES-1:0] hist_data;
  logic hist_busy_q;
  logic hist_first_q;
  logic [HIST_COUNT_WIDTH-1:0] hist_remaining_q;
  logic [STAMP_WIDTH-1:0] hist_stamp_q;
  logic signed [OFFSET_WIDTH-1:0] hist_offset;
  logic [FLIGHT_WIDTH-1:0] act_pairs_q;
  logic [GUARD_PAIRS_WIDTH-1:0] guard_pairs;
  logic [STAMP_WIDTH-1:0] hist_index;
  logic hist_take;
  logic [3:1] hist_tag_q;
  logic [3:1] hist_last_q;
  logic [LANES-1:0][1:0][SAMPLE_WIDTH-1:0] hist_magnitude_q;
  power_t [LANES-1:0] hist_sum_q;
  logic [LANES-1:0][BIN_WIDTH-1:0] hist_bin_q;
  logic [HIST_BINS-1:0][HIST_COUNT_WIDTH-1:0] bins_q;
  logic hist_done_q;

  // counters
  logic [COUNT_WIDTH-1:0] trip_count_q;
  logic [COUNT_WIDTH-1:0] sat_count_q;
  logic [CFR_STAGES-1:0][COUNT_WIDTH-1:0] clip_count_q;
  logic [CFR_STAGES-1:0] clip;

  logic unused_marks;
  assign unused_marks = in.mark ^ cfr_out.mark;

  hmp_reset_leaves #(
      .LEAVES(RESET_LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign stream_rst_n = leaf_rst_n[LEAF_STREAM];
  assign hist_rst_n   = leaf_rst_n[LEAF_HIST];

  // window size, clamped to 1 to 20
  always_comb begin
    window_log2 = cfg.window_log2;
    if (window_log2 == 5'd0) begin
      window_log2 = 5'd1;
    end else if (window_log2 > 5'(MAX_WINDOW_LOG2)) begin
      window_log2 = 5'(MAX_WINDOW_LOG2);
    end
  end

  assign last_position = POSITION_WIDTH'((1 << (window_log2 - 5'd1)) - 1);

  // release restarts the windows with the next pair
  assign release_now = cfg.release_mute && tripped_q;
  assign flush = !cfg.enable || release_now;

  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      stage_valid_q <= '0;
      stage_tag_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[DECISION_DEPTH-1:1], in.valid};
      stage_tag_q   <= flush ? '0 : {stage_tag_q[DECISION_DEPTH-1:1], in.valid};
    end
  end

  // The first pair after a release is the first with a raised gain. Pairs that entered up to
  // the release keep ramping down, so the gain turns at that pair without a step.
  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      before_release_q <= '0;
    end else if (release_now) begin
      before_release_q <= {stage_valid_q[DECISION_DEPTH-2:1], in.valid};
    end else begin
      before_release_q <= {before_release_q[DECISION_DEPTH-2:1], 1'b0};
    end
  end

  assign release_falling = release_now ? (|{stage_valid_q[DECISION_DEPTH-1:1], in.valid})
                                       : (|before_release_q);

  always_ff @(posedge clk) begin
    stage_data_q <= {stage_data_q[DECISION_DEPTH-1:1], in.data};
  end

  // stage 2 squares, one register per component so that the power sum waits a stage
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      square_q[lane][0] <= sample_square(stage_data_q[1][lane].i);
      square_q[lane][1] <= sample_square(stage_data_q[1][lane].q);
    end
  end

  // stage 3 sample powers, pair power and peaks
  always_comb begin
    pair_sum   = '0;
    pair_peaks = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      sample_power[lane] = square_q[lane][0] + square_q[lane][1];
      pair_sum = pair_sum + PAIR_POWER_WIDTH'(sample_power[lane]);
      pair_peaks = pair_peaks + 2'(sample_power[lane] > power_t'(cfg.peak_limit));
    end
  end

  always_ff @(posedge clk) begin
    pair_power_q <= pair_sum;
    pair_peaks_q <= pair_peaks;
  end

  // stage 4 window position and low sum
  assign window_first = position_q == '0;
  assign window_last = position_q == last_position;
  assign sum_low_next = (window_first ? '0 : {1'b0, sum_low_q}) + (SUM_LOW_WIDTH + 1)'(pair_power_q);

  always_ff @(posedge clk) begin
    if (!stream_rst_n || flush) begin
      position_q <= '0;
      window_start_q <= 1'b0;
      window_end_q <= 1'b0;
      sum_low_q <= '0;
      sum_carry_q <= '0;
      peak_total_q <= '0;
    end else if (stage_tag_q[3]) begin
      position_q <= window_last ? '0 : position_q + 1'b1;
      window_start_q <= window_first;
      window_end_q <= window_last;
      sum_low_q <= sum_low_next[SUM_LOW_WIDTH-1:0];
      sum_carry_q <= 2'(sum_low_next[SUM_LOW_WIDTH]) + 2'(pair_power_q[PAIR_POWER_WIDTH-1]);
      peak_total_q <= (window_first ? '0 : peak_total_q) + PEAK_TOTAL_WIDTH'(pair_peaks_q);
    end else begin
      window_start_q <= 1'b0;
      window_end_q <= 1'b0;
      sum_carry_q <= '0;
    end
  end

  // stage 5 high sum, mean power check and first peak excess
  assign sum_high_next = (window_start_q ? '0 : sum_high_q) + SUM_HIGH_WIDTH'(sum_carry_q);
  assign peak_over = peak_total_q > PEAK_TOTAL_WIDTH'(cfg.peak_count);
  assign window_sum = {sum_high_next, sum_low_q};
  assign window_mean = window_sum >> window_log2;
  assign power_over = (window_mean[SUM_WIDTH-1:MEAN_WIDTH] != '0)
      || (window_mean[MEAN_WIDTH-1:0] > MEAN_WIDTH'(cfg.power_limit));

  always_ff @(posedge clk) begin
    if (!stream_rst_n || flush) begin
      sum_high_q <= '0;
      power_over_q <= 1'b0;
      peak_exceeded_q <= 1'b0;
      peak_first_q <= 1'b0;
    end else if (stage_tag_q[4]) begin
      sum_high_q <= sum_high_next;
      power_over_q <= window_end_q && power_over;
      peak_exceeded_q <= peak_over;
      peak_first_q <= peak_over && (window_start_q || !peak_exceeded_q);
    end else begin
      power_over_q <= 1'b0;
      peak_first_q <= 1'b0;
    end
  end

  // stage 6 trip flags
  always_ff @(posedge clk) begin
    if (!stream_rst_n || flush) begin
      power_trip_q <= 1'b0;
      peak_trip_q  <= 1'b0;
    end else begin
      power_trip_q <= power_over_q;
      peak_trip_q  <= peak_first_q;
    end
  end

  // trip state, decided on the pair that takes its gain in this cycle
  assign power_hit = stage_tag_q[DECISION_DEPTH] && power_trip_q;
  assign peak_hit  = stage_tag_q[DECISION_DEPTH] && peak_trip_q;

  always_comb begin
    new_cause = '0;
    new_cause[CAUSE_POWER] = power_hit;
    new_cause[CAUSE_PEAK] = peak_hit;
    new_cause[CAUSE_FIRMWARE] = cfg.mute;
  end

  assign trip_now = !tripped_q && !release_now && (|new_cause);
  assign counted_trip = trip_now && (power_hit || peak_hit);
  assign tripped_next = release_now ? 1'b0 : (tripped_q || (|new_cause));

  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      tripped_q <= 1'b0;
      cause_q <= '0;
      trip_q <= 1'b0;
    end else begin
      tripped_q <= tripped_next;
      trip_q <= trip_now;
      if (release_now) begin
        cause_q <= '0;
      end else begin
        cause_q <= cause_q | new_cause;
      end
    end
  end

  // gain ramp, one step per pair
  assign gain_down = (gain_q > GAIN_WIDTH'(cfg.ramp_step)) ? gain_q - GAIN_WIDTH'(cfg.ramp_step) : '0;
  assign gain_up_sum = (GAIN_WIDTH + 1)'(gain_q) + (GAIN_WIDTH + 1)'(cfg.ramp_step);
  assign gain_up = (gain_up_sum >= (GAIN_WIDTH + 1)'(GAIN_UNITY)) ? GAIN_UNITY : gain_up_sum[GAIN_WIDTH-1:0];

  always_comb begin
    gain_next = gain_q;
    if (stage_valid_q[DECISION_DEPTH]) begin
      gain_next = (tripped_next || release_falling) ? gain_down : gain_up;
    end
  end

  // The status flags are registered from the next gain and trip state, so they read the
  // same as flags decoded from the current ones and leave the register read path short.
  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      gain_q <= GAIN_UNITY;
      ramping_q <= 1'b0;
      unity_q <= 1'b1;
    end else begin
      gain_q <= gain_next;
      ramping_q <= tripped_next ? gain_next != '0 : gain_next != GAIN_UNITY;
      unity_q <= !tripped_next && gain_next == GAIN_UNITY;
    end
  end

  // The gain is split into a high and a low part, and the two partial products are registered
  // and summed with the rounding in the output stage, because the whole product does not fit one
  // clock after placement. The low partial product drops its bits below the split, which never
  // carry into the rounded sample. The sum wraps in its register width, which holds the result
  // because the gain never exceeds unity.
  localparam int unsigned GAIN_LOW_WIDTH = 8;
  localparam int unsigned GAIN_HIGH_WIDTH = GAIN_WIDTH - GAIN_LOW_WIDTH;
  localparam int unsigned HIGH_WIDTH = SAMPLE_WIDTH + GAIN_HIGH_WIDTH - 1;
  localparam int unsigned LOW_PRODUCT_WIDTH = SAMPLE_WIDTH + GAIN_LOW_WIDTH + 1;
  localparam int unsigned ROUND_SHIFT = GAIN_FRAC - GAIN_LOW_WIDTH;

  typedef struct packed {
    logic signed [HIGH_WIDTH-1:0] high;
    sample_t low;
  } partial_t;

  typedef struct packed {
    partial_t q;
    partial_t i;
  } partial_iq_t;

  partial_iq_t [LANES-1:0] product_q;

  function automatic partial_t gain_product(sample_t sample, logic [GAIN_WIDTH-1:0] gain);
    logic signed [LOW_PRODUCT_WIDTH-1:0] low_product;
    partial_t partial;
    partial.high = sample * $signed({1'b0, gain[GAIN_WIDTH-1:GAIN_LOW_WIDTH]}) +
        HIGH_WIDTH'(1 << (ROUND_SHIFT - 1));
    low_product = sample * $signed({1'b0, gain[GAIN_LOW_WIDTH-1:0]});
    partial.low = SAMPLE_WIDTH'(low_product >>> GAIN_LOW_WIDTH);
    return partial;
  endfunction

  // The rounded product stays within |z|, so only the value -32768, which never reaches a unit
  // input, needs the symmetric clamp.
  function automatic sample_t gain_round(partial_t partial);
    logic signed [HIGH_WIDTH-1:0] sum;
    logic signed [ROUNDED_WIDTH-1:0] rounded;
    sum = partial.high + HIGH_WIDTH'(partial.low);
    rounded = ROUNDED_WIDTH'(sum >>> ROUND_SHIFT);
    return (rounded < ROUNDED_WIDTH'(SAMPLE_MIN)) ? SAMPLE_MIN : SAMPLE_WIDTH'(rounded);
  endfunction

  // gain product
  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      product_valid_q <= 1'b0;
      product_zero_q  <= 1'b0;
    end else begin
      product_valid_q <= stage_valid_q[DECISION_DEPTH];
      product_zero_q  <= tripped_next && (gain_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_q[lane].i <= gain_product(stage_data_q[DECISION_DEPTH][lane].i, gain_q);
      product_q[lane].q <= gain_product(stage_data_q[DECISION_DEPTH][lane].q, gain_q);
    end
  end

  // output rounding and mute
  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      dac_q <= '0;
      dac_valid_q <= 1'b0;
      pa_mute_q <= 1'b0;
    end else begin
      dac_valid_q <= product_valid_q;
      for (int lane = 0; lane < LANES; lane++) begin
        dac_q[lane].i <= product_valid_q ? gain_round(product_q[lane].i) : '0;
        dac_q[lane].q <= product_valid_q ? gain_round(product_q[lane].q) : '0;
      end
      if (release_now) begin
        pa_mute_q <= 1'b0;
      end else if (product_valid_q && product_zero_q && tripped_q) begin
        pa_mute_q <= 1'b1;
      end
    end
  end

  // dac port at its reset values from the first cycle of reset
  assign dac_data = stream_rst_n ? dac_q : '0;
  assign dac_valid = dac_valid_q && stream_rst_n;
  assign pa_mute = !stream_rst_n || pa_mute_q;

  assign cfg.tripped = tripped_q;
  assign cfg.cause = cause_q;
  assign cfg.muted = pa_mute_q;
  assign cfg.ramping = ramping_q;
  assign cfg.unity = unity_q;
  assign cfg.trip = trip_q;

  // histogram source and sample selection
  assign hist_valid = cfg.hist_source ? dac_valid_q : cfr_out.valid;
  assign hist_data = cfg.hist_source ? dac_q : cfr_out.data;
  assign hist_take = hist_busy_q && !cfg.hist_start && hist_valid && hist_remaining_q != '0;

  // The pairs between the histogram source and the predistorter output are counted, not assumed
  // from the latency, so that the stamp stays right after reset and across gaps in the stream.
  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      act_pairs_q <= '0;
    end else if (cfr_out.valid != in.valid) begin
      act_pairs_q <= cfr_out.valid ? act_pairs_q + 1'b1 : act_pairs_q - 1'b1;
    end
  end

  always_comb begin
    guard_pairs = GUARD_PAIRS_WIDTH'(product_valid_q) + GUARD_PAIRS_WIDTH'(dac_valid_q);
    for (int stage = 1; stage <= DECISION_DEPTH; stage++) begin
      guard_pairs = guard_pairs + GUARD_PAIRS_WIDTH'(stage_valid_q[stage]);
    end
  end

  assign hist_offset = cfg.hist_source ? -$signed(
      OFFSET_WIDTH'(guard_pairs) << 1
  ) : $signed(
      OFFSET_WIDTH'(act_pairs_q) << 1
  );
  assign hist_index = cfg.sample_index + STAMP_WIDTH'(hist_offset);

  always_ff @(posedge clk) begin
    if (!hist_rst_n) begin
      hist_busy_q <= 1'b0;
      hist_first_q <= 1'b0;
      hist_remaining_q <= '0;
      hist_stamp_q <= '0;
      hist_tag_q <= '0;
      hist_last_q <= '0;
      hist_done_q <= 1'b0;
    end else begin
      hist_tag_q  <= {hist_tag_q[2:1], hist_take};
      hist_last_q <= {hist_last_q[2:1], hist_take && hist_remaining_q == 1};
      hist_done_q <= 1'b0;
      if (cfg.hist_start) begin
        hist_busy_q <= 1'b1;
        hist_first_q <= 1'b1;
        hist_remaining_q <= cfg.hist_len;
        hist_tag_q <= '0;
        hist_last_q <= '0;
      end else begin
        if (hist_take) begin
          hist_remaining_q <= hist_remaining_q - 1'b1;
          hist_first_q <= 1'b0;
          if (hist_first_q) begin
            hist_stamp_q <= hist_index;
          end
        end
        if (hist_busy_q && (hist_last_q[3] || hist_remaining_q == '0 && hist_tag_q == '0)) begin
          hist_busy_q <= 1'b0;
          hist_done_q <= 1'b1;
        end
      end
    end
  end

  // histogram magnitude, power and bin, one stage each
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_t shifted;
      hist_magnitude_q[lane][0] <= sample_magnitude(hist_data[lane].i);
      hist_magnitude_q[lane][1] <= sample_magnitude(hist_data[lane].q);
      hist_sum_q[lane] <= power_t'(fold_square(
          hist_magnitude_q[lane][0]
      )) + power_t'(fold_square(
          hist_magnitude_q[lane][1]
      ));
      shifted = hist_sum_q[lane] >> cfg.hist_shift;
      hist_bin_q[lane] <= (shifted > power_t'(HIST_BINS - 1)) ? BIN_WIDTH'(HIST_BINS - 1)
                                                                : BIN_WIDTH'(shifted);
    end
  end

  // bins count without an enable, a cycle without a counted pair adds zero
  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_bin
    localparam int unsigned LEAF = (bin < BINS_LOW) ? LEAF_HIST : LEAF_BINS_HIGH;

    logic [1:0] increment;

    assign increment = hist_tag_q[3]
        ? 2'(hist_bin_q[0] == BIN_WIDTH'(bin)) + 2'(hist_bin_q[1] == BIN_WIDTH'(bin)) : 2'd0;

    always_ff @(posedge clk) begin
      if (!leaf_rst_n[LEAF] || cfg.hist_start) begin
        bins_q[bin] <= '0;
      end else begin
        bins_q[bin] <= bins_q[bin] + HIST_COUNT_WIDTH'(count_room(bins_q[bin], increment));
      end
    end
  end

  assign cfg.hist_done = hist_done_q;
  assign cfg.hist_busy = hist_busy_q;
  assign cfg.hist_stamp = hist_stamp_q;
  assign cfg.hist_bins = bins_q;

  // event counters
  assign clip = {cfr2_cfg.clip, cfr1_cfg.clip};

  always_ff @(posedge clk) begin
    if (!stream_rst_n) begin
      trip_count_q <= '0;
      sat_count_q  <= '0;
      clip_count_q <= '0;
    end else begin
      trip_count_q <= count_add(cfg.clear_counters ? '0 : trip_count_q, {1'b0, counted_trip});
      sat_count_q <= count_add(
          cfg.clear_counters ? '0 : sat_count_q, 2'(dpd_cfg.saturated[0]) + 2'(dpd_cfg.saturated[1])
      );
      for (int stage = 0; stage < CFR_STAGES; stage++) begin
        clip_count_q[stage] <=
            count_add(cfg.clear_counters ? '0 : clip_count_q[stage], {1'b0, clip[stage]});
      end
    end
  end

  assign cfg.trip_count = trip_count_q;
  assign cfg.sat_count  = sat_count_q;
  assign cfg.clip_count = clip_count_q;

endmodule
