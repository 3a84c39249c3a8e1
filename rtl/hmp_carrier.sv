module hmp_carrier
  import hmp_pkg::*;
  import hmp_coef_pkg::*;
#(
    parameter int unsigned NUM_CARRIERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] s_axis_tvalid,
    output logic [1:0] s_axis_tready,
    input logic [1:0][IQ_WIDTH-1:0] s_axis_tdata,
    hmp_car_cfg_if.unit cfg,
    hmp_iq_if.source out
);

  localparam int unsigned CADENCE_WIDTH = $clog2(CADENCE);
  localparam int unsigned ANGLE_WIDTH = SINE_INDEX_WIDTH + 2;
  localparam int unsigned FOLD_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned MIX_PRODUCT_WIDTH = SAMPLE_WIDTH + FOLD_WIDTH;
  localparam int unsigned MIX_SUM_WIDTH = MIX_PRODUCT_WIDTH + 1;
  localparam logic signed [MIX_SUM_WIDTH-1:0] MIX_ROUND = MIX_SUM_WIDTH'(1) <<< (TRIG_FRAC - 1);
  localparam int unsigned GAIN_PRODUCT_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned GAIN_SUM_WIDTH = GAIN_PRODUCT_WIDTH + 1;

  // reset leaves, one for the control state and one per section of the delay line
  localparam int unsigned LINE_LENGTH = (NUM_CARRIERS > 1) ? 2 * CHAN_TAPS - 1 : CHAN_TAPS;
  localparam int unsigned LINE_SECTION = 16;
  localparam int unsigned LINE_SECTIONS = (LINE_LENGTH + LINE_SECTION - 1) / LINE_SECTION;
  localparam int unsigned LEAF_CONTROL = 0;
  localparam int unsigned LEAF_LINE = 1;
  localparam int unsigned RESET_LEAVES = LEAF_LINE + LINE_SECTIONS;

  // pipeline stages, counted in cycles after the filter engine reads a carrier;
  // the filter holds group, tree and result registers
  localparam int unsigned FIR_STAGE = 3;
  localparam int unsigned MIX_STAGE = FIR_STAGE;
  localparam int unsigned GAIN_STAGE = MIX_STAGE + 2;
  localparam int unsigned SELECT_STAGE = GAIN_STAGE - 1;
  localparam int unsigned ACC_STAGE = GAIN_STAGE + 1;
  localparam int unsigned SUM_STAGE = ACC_STAGE + 1;

  typedef struct packed {
    logic valid;
    logic carrier;
    logic mark;
  } tag_t;

  logic [RESET_LEAVES-1:0] leaf_rst_n;
  logic control_rst_n;
  logic [LINE_SECTIONS-1:0] line_rst_n;

  logic [CADENCE_WIDTH-1:0] cadence;
  logic [CADENCE_WIDTH-1:0] cadence_next;
  logic slot;
  logic slot_next;

  logic commit_pending;
  logic mark_next;
  logic mark_slot;
  logic slot_mark;

  logic [NUM_CARRIERS-1:0] enable;
  logic [NUM_CARRIERS-1:0] enable_next;
  logic [NUM_CARRIERS-1:0] tready;
  logic [NUM_CARRIERS-1:0][PHASE_WIDTH-1:0] freq;
  logic [NUM_CARRIERS-1:0][PHASE_WIDTH-1:0] phase;
  logic [NUM_CARRIERS-1:0] underflow;
  iq_t accepted[NUM_CARRIERS];
  logic line_clk;
  logic freq_clk;
  logic phase_clk;

  logic engine_carrier;
  tag_t engine_tag;
  tag_t tag_pipe[SUM_STAGE];
  logic [ANGLE_WIDTH-1:0] engine_angle;

  iq_t filtered;
  sample_t cosine;

  logic signed [FOLD_WIDTH-1:0] mix_a_sum;
  logic signed [FOLD_WIDTH-1:0] mix_trig_diff;
  logic signed [FOLD_WIDTH-1:0] mix_trig_sum;
  logic signed [MIX_PRODUCT_WIDTH-1:0] mix_k1;
  logic signed [MIX_PRODUCT_WIDTH-1:0] mix_k2;
  logic signed [MIX_PRODUCT_WIDTH-1:0] mix_k3;
  logic signed [MIX_SUM_WIDTH-1:0] mix_i;
  logic signed [MIX_SUM_WIDTH-1:0] mix_q;
  iq_t mixed;

  tag_t select_tag;
  logic acc_carrier;
  tag_t sum_tag;
  logic signed [NUM_CARRIERS-1:0][SAMPLE_WIDTH-1:0] gain;
  logic signed [NUM_CARRIERS-1:0][SAMPLE_WIDTH-1:0] gain_now;
  sample_t gain_selected_q;
  logic gain_zero_q;
  logic signed [GAIN_PRODUCT_WIDTH-1:0] weighted_i;
  logic signed [GAIN_PRODUCT_WIDTH-1:0] weighted_q;
  logic signed [GAIN_SUM_WIDTH-1:0] acc_i;
  logic signed [GAIN_SUM_WIDTH-1:0] acc_q;

  hmp_reset_leaves #(
      .LEAVES(RESET_LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign control_rst_n = leaf_rst_n[LEAF_CONTROL];
  assign line_rst_n = leaf_rst_n[LEAF_LINE+:LINE_SECTIONS];

  // cadence
  assign cadence_next = (cadence == CADENCE_WIDTH'(CADENCE - 1)) ? '0 : cadence + 1'b1;
  assign slot = (cadence == CADENCE_WIDTH'(0)) || (cadence == CADENCE_WIDTH'(2));
  assign slot_next = (cadence_next == CADENCE_WIDTH'(0)) || (cadence_next == CADENCE_WIDTH'(2));

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      cadence <= '0;
    end else begin
      cadence <= cadence_next;
    end
  end

  // commit, applied from the first even slot at least one cycle after commit_start
  assign mark_next   = (cadence_next == CADENCE_WIDTH'(0)) && (commit_pending || cfg.commit_start);
  assign enable_next = mark_next ? cfg.enable : enable;

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      commit_pending <= 1'b0;
      mark_slot <= 1'b0;
      slot_mark <= 1'b0;
      enable <= '0;
      tready <= '0;
    end else begin
      commit_pending <= (commit_pending || cfg.commit_start) && !mark_next;
      mark_slot <= mark_next;
      if (slot) begin
        slot_mark <= mark_slot;
      end
      enable <= enable_next;
      tready <= slot_next ? enable_next : '0;
    end
  end

  // Frequency words, phases and gains hold for many clocks, so they are clocked
  // through gates that also open in reset.
  hmp_clock_gate u_freq_gate (
      .clk(clk),
      .enable(mark_next || !control_rst_n),
      .gated_clk(freq_clk)
  );

  hmp_clock_gate u_phase_gate (
      .clk(clk),
      .enable(slot || !control_rst_n),
      .gated_clk(phase_clk)
  );

  always_ff @(posedge freq_clk) begin
    if (!control_rst_n) begin
      freq <= '0;
    end else begin
      freq <= cfg.freq;
    end
  end

  // carrier inputs and phase accumulators
  for (genvar q = 0; q < NUM_CARRIERS; q++) begin : g_input
    assign accepted[q] = (tready[q] && s_axis_tvalid[q]) ? s_axis_tdata[q] : '0;

    always_ff @(posedge phase_clk) begin
      if (!control_rst_n) begin
        phase[q] <= '0;
      end else begin
        phase[q] <= phase[q] + freq[q];
      end
    end

    always_ff @(posedge clk) begin
      if (!control_rst_n) begin
        underflow[q] <= 1'b0;
      end else begin
        underflow[q] <= slot && tready[q] && !s_axis_tvalid[q];
      end
    end
  end

  assign cfg.underflow = underflow;

  // tready is held low from the first cycle of reset
  if (NUM_CARRIERS > 1) begin : g_two_ready
    assign s_axis_tready = control_rst_n ? tready : '0;
  end else begin : g_one_ready
    logic unused_carrier1;

    assign s_axis_tready   = {1'b0, tready[0] && control_rst_n};
    assign unused_carrier1 = ^{s_axis_tvalid[1], s_axis_tdata[1]};
  end

  // filter engine, carrier 0 in the cycle after a slot and carrier 1 in the next
  assign engine_carrier = (cadence == CADENCE_WIDTH'(2)) || (cadence == CADENCE_WIDTH'(4));
  assign engine_tag = '{valid: (cadence != '0), carrier: engine_carrier, mark: slot_mark};

  // The delay lines shift only when a sample enters, so they run on a gated clock
  // instead of holding through an enable multiplexer per flop. The gate also opens
  // in reset to clear them. The lines keep their reset, because the filter reads
  // every tap from the first slot and the carrier samples before reset count as zero.
  if (NUM_CARRIERS > 1) begin : g_two_engine
    iq_t line[LINE_LENGTH];
    iq_t line_in;
    iq_t second_held;
    iq_t engine_taps[CHAN_TAPS];

    // One line holds both carriers interleaved. Carrier 0 shifts in at the slot and
    // carrier 1 one clock later, so the even positions hold the taps of carrier 0 in
    // the clock after a slot and those of carrier 1 in the clock after that, and the
    // engine reads them without a carrier multiplexer.
    hmp_clock_gate u_line_gate (
        .clk(clk),
        .enable((cadence != CADENCE_WIDTH'(CADENCE - 1)) || !control_rst_n),
        .gated_clk(line_clk)
    );

    assign line_in = slot ? accepted[0] : second_held;

    always_ff @(posedge line_clk) begin
      if (!line_rst_n[0]) begin
        second_held <= '0;
      end else begin
        second_held <= accepted[1];
      end
    end

    for (genvar k = 0; k < LINE_LENGTH; k++) begin : g_line
      iq_t line_next;

      if (k == 0) begin : g_first
        assign line_next = line_in;
      end else begin : g_next
        assign line_next = line[k-1];
      end

      always_ff @(posedge line_clk) begin
        if (!line_rst_n[k/LINE_SECTION]) begin
          line[k] <= '0;
        end else begin
          line[k] <= line_next;
        end
      end
    end

    for (genvar k = 0; k < CHAN_TAPS; k++) begin : g_tap
      assign engine_taps[k] = line[2*k];
    end

    assign engine_angle = engine_carrier ? phase[1][PHASE_WIDTH-1-:ANGLE_WIDTH]
        : phase[0][PHASE_WIDTH-1-:ANGLE_WIDTH];

    hmp_chan_fir u_fir (
        .clk(clk),
        .taps(engine_taps),
        .filtered(filtered)
    );
  end else begin : g_one_engine
    iq_t line[LINE_LENGTH];

    hmp_clock_gate u_line_gate (
        .clk(clk),
        .enable(slot || !control_rst_n),
        .gated_clk(line_clk)
    );

    for (genvar k = 0; k < LINE_LENGTH; k++) begin : g_line
      iq_t line_next;

      if (k == 0) begin : g_first
        assign line_next = accepted[0];
      end else begin : g_next
        assign line_next = line[k-1];
      end

      always_ff @(posedge line_clk) begin
        if (!line_rst_n[k/LINE_SECTION]) begin
          line[k] <= '0;
        end else begin
          line[k] <= line_next;
        end
      end
    end

    assign engine_angle = phase[0][PHASE_WIDTH-1-:ANGLE_WIDTH];

    hmp_chan_fir u_fir (
        .clk(clk),
        .taps(line),
        .filtered(filtered)
    );
  end

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      for (int k = 0; k < SUM_STAGE; k++) begin
        tag_pipe[k] <= '0;
      end
    end else begin
      tag_pipe[0] <= engine_tag;
      for (int k = 1; k < SUM_STAGE; k++) begin
        tag_pipe[k] <= tag_pipe[k-1];
      end
    end
  end

  // cosine and the trig pre-adds, registered alongside the filter result
  hmp_nco u_nco (
      .clk(clk),
      .angle(engine_angle),
      .cosine(cosine),
      .sine_plus_cosine(mix_trig_sum),
      .sine_minus_cosine(mix_trig_diff)
  );

  // mixer, three products
  assign mix_i = MIX_SUM_WIDTH'(mix_k1) - MIX_SUM_WIDTH'(mix_k3) + MIX_ROUND;
  assign mix_q = MIX_SUM_WIDTH'(mix_k1) + MIX_SUM_WIDTH'(mix_k2) + MIX_ROUND;

  // the sample pre-add is the one adder ahead of a product
  assign mix_a_sum = FOLD_WIDTH'(filtered.i) + FOLD_WIDTH'(filtered.q);

  always_ff @(posedge clk) begin
    mix_k1  <= MIX_PRODUCT_WIDTH'(cosine) * MIX_PRODUCT_WIDTH'(mix_a_sum);
    mix_k2  <= MIX_PRODUCT_WIDTH'(filtered.i) * MIX_PRODUCT_WIDTH'(mix_trig_diff);
    mix_k3  <= MIX_PRODUCT_WIDTH'(filtered.q) * MIX_PRODUCT_WIDTH'(mix_trig_sum);

    mixed.i <= saturate(64'(mix_i >>> TRIG_FRAC));
    mixed.q <= saturate(64'(mix_q >>> TRIG_FRAC));
  end

  // Gains are switched by the mark as it passes, and the gain of each product is selected
  // and registered a stage ahead of it. The committed gain read here is held from the
  // arming of the commit until the mark has left the unit.
  assign select_tag = tag_pipe[SELECT_STAGE-1];
  assign acc_carrier = tag_pipe[ACC_STAGE-1].carrier;
  assign sum_tag = tag_pipe[SUM_STAGE-1];

  for (genvar q = 0; q < NUM_CARRIERS; q++) begin : g_gain
    logic gain_load;
    logic gain_clk;

    assign gain_now[q] = select_tag.mark ? cfg.gain[q] : gain[q];
    assign gain_load   = select_tag.valid && select_tag.mark && (select_tag.carrier == q[0]);

    hmp_clock_gate u_gain_gate (
        .clk(clk),
        .enable(gain_load || !control_rst_n),
        .gated_clk(gain_clk)
    );

    always_ff @(posedge gain_clk) begin
      if (!control_rst_n) begin
        gain[q] <= SAMPLE_WIDTH'(UNITY_GAIN);
      end else begin
        gain[q] <= cfg.gain[q];
      end
    end
  end

  if (NUM_CARRIERS > 1) begin : g_two_gain
    always_ff @(posedge clk) begin
      gain_selected_q <= select_tag.carrier ? gain_now[1] : gain_now[0];
    end

    assign gain_zero_q = 1'b0;
  end else begin : g_one_gain
    always_ff @(posedge clk) begin
      gain_selected_q <= gain_now[0];
      gain_zero_q <= select_tag.carrier;
    end
  end

  always_ff @(posedge clk) begin
    if (gain_zero_q) begin
      weighted_i <= '0;
      weighted_q <= '0;
    end else begin
      weighted_i <= gain_selected_q * mixed.i;
      weighted_q <= gain_selected_q * mixed.q;
    end
  end

  // carrier sum
  always_ff @(posedge clk) begin
    if (!acc_carrier) begin
      acc_i <= GAIN_SUM_WIDTH'(weighted_i) + (GAIN_SUM_WIDTH'(1) <<< (GAIN_FRAC - 1));
      acc_q <= GAIN_SUM_WIDTH'(weighted_q) + (GAIN_SUM_WIDTH'(1) <<< (GAIN_FRAC - 1));
    end else begin
      acc_i <= acc_i + GAIN_SUM_WIDTH'(weighted_i);
      acc_q <= acc_q + GAIN_SUM_WIDTH'(weighted_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      out.valid <= 1'b0;
      out.mark  <= 1'b0;
      out.data  <= '0;
    end else begin
      out.valid <= sum_tag.valid && sum_tag.carrier;
      out.mark  <= sum_tag.valid && sum_tag.carrier && sum_tag.mark;
      if (sum_tag.valid && sum_tag.carrier) begin
        out.data[0].i <= saturate(64'(acc_i >>> GAIN_FRAC));
        out.data[0].q <= saturate(64'(acc_q >>> GAIN_FRAC));
      end
    end
  end

endmodule
