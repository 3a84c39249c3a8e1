module hmp_obs #(
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic [hmp_pkg::LANES*hmp_pkg::OBS_IQ_WIDTH-1:0] obs_data,
    input logic obs_valid,
    input logic tdd_tx_on,
    hmp_iq_if.sink ref_in,

    hmp_adapt_cfg_if.obs   cfg,
    hmp_phase_if.sequencer align_phase,
    hmp_phase_if.sequencer gram_phase,
    hmp_phase_if.sequencer solve_phase,
    hmp_phase_if.sequencer build_phase,

    hmp_ram_port_if.slave align_ref_ram,
    hmp_ram_port_if.slave align_obs_ram,
    hmp_ram_port_if.slave gram_ref_ram,
    hmp_ram_port_if.slave gram_obs_ram,
    hmp_win_if.slave cap_win
);

  import hmp_pkg::*;

  localparam int unsigned WORDS = CAPTURE_LEN / LANES;
  localparam int unsigned WORD_WIDTH = $clog2(WORDS);
  localparam int unsigned CAPTURE_LOG2 = $clog2(CAPTURE_LEN);
  localparam int unsigned SPAN_WIDTH = OBS_DELAY_WIDTH + 1;
  localparam int unsigned DC_FRAC = 16;
  localparam int unsigned DC_WIDTH = OBS_WIDTH + DC_FRAC;
  localparam int unsigned MAGNITUDE_WIDTH = OBS_WIDTH - 1;
  localparam int unsigned SQUARE_WIDTH = 2 * MAGNITUDE_WIDTH;
  localparam int unsigned ACC_POWER_WIDTH = SQUARE_WIDTH + 1 + CAPTURE_LOG2;
  localparam int unsigned SAT_COUNT_WIDTH = CAPTURE_LOG2 + 1;
  localparam int unsigned SAT_FIELD_WIDTH = 16;
  localparam int unsigned DRAIN_CYCLES = 3;
  localparam int unsigned WINDOW_WHICH_BIT = 12;
  localparam int unsigned LEAF_CAPTURE = 0;
  localparam int unsigned LEAF_SEQUENCER = 1;
  localparam int unsigned LEAVES = 2;
  localparam int unsigned SOURCES = 4;
  localparam logic signed [OBS_WIDTH-1:0] OBS_MAX = OBS_WIDTH'((1 << (OBS_WIDTH - 1)) - 1);
  localparam logic signed [OBS_WIDTH-1:0] OBS_MIN = -OBS_MAX;
  localparam logic [SPAN_WIDTH-1:0] LAST_WORD = SPAN_WIDTH'(WORDS - 1);
  localparam logic signed [DC_WIDTH:0] DC_HALF = (DC_WIDTH + 1)'(1 << (DC_FRAC - 1));

  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_RUN,
    CAP_DRAIN,
    CAP_HOLD
  } cap_state_e;

  typedef enum logic [1:0] {
    SOURCE_CAPTURE,
    SOURCE_ALIGN,
    SOURCE_GRAM,
    SOURCE_WINDOW
  } source_e;

  typedef logic [SOURCES-1:0] source_t;

  typedef logic signed [OBS_WIDTH-1:0] obs_sample_t;
  typedef logic signed [DC_WIDTH-1:0] dc_t;
  typedef logic signed [OBS_WIDTH:0] dc_round_t;

  // A stored sample is clamped to +-8191, so its magnitude fits 13 bits and the square
  // folds its symmetric partial products.
  function automatic logic [SQUARE_WIDTH-1:0] magnitude_square(obs_sample_t value);
    logic [MAGNITUDE_WIDTH-1:0] magnitude;
    logic [SQUARE_WIDTH-1:0] total;
    magnitude = value[OBS_WIDTH-1] ? MAGNITUDE_WIDTH'(-value) : MAGNITUDE_WIDTH'(value);
    total = '0;
    for (int row = 0; row < MAGNITUDE_WIDTH; row++) begin
      logic [SQUARE_WIDTH-1:0] partial;
      partial = '0;
      partial[2*row] = magnitude[row];
      for (int column = row + 1; column < MAGNITUDE_WIDTH; column++) begin
        partial[row+column+1] = magnitude[row] & magnitude[column];
      end
      total = total + partial;
    end
    return total;
  endfunction

  // reset tree
  logic [LEAVES-1:0] leaf_rst_n;
  logic capture_rst_n;

  // sequencer
  phase_e next_phase;
  logic capture_arm;
  logic capture_active;
  logic capture_discard_q;
  logic capture_end_q;
  reject_e capture_verdict_q;

  // capture control at port timing
  cap_state_e cap_state_q;
  logic [SPAN_WIDTH-1:0] span_q;
  logic [1:0] drain_q;
  logic [SPAN_WIDTH-1:0] half_delay;
  logic [SPAN_WIDTH-1:0] obs_index;
  logic capture_first;
  logic capture_running;
  logic ref_take;
  logic obs_take;
  logic obs_last;
  logic abandon;
  logic flush;

  // observation pipeline
  obs_sample_t [LANES-1:0][1:0] raw_q;
  logic raw_valid_q;
  logic raw_frozen_q;
  logic raw_take_q;
  logic [WORD_WIDTH-1:0] raw_addr_q;
  obs_sample_t [LANES-1:0][1:0] corr_q;
  logic [LANES-1:0] corr_sat_q;
  logic corr_take_q;
  logic [WORD_WIDTH-1:0] corr_addr_q;
  logic [LANES-1:0][SQUARE_WIDTH:0] power_q;
  logic power_take_q;

  // dc estimate per component, 16 fractional bits
  dc_t [1:0] dc_q;
  dc_round_t [1:0] dc_round;

  // capture statistics
  logic [ACC_POWER_WIDTH-1:0] power_sum_q;
  logic [OBS_POWER_WIDTH-1:0] peak_q;
  logic [SAT_COUNT_WIDTH-1:0] sat_count_q;
  logic [OBS_POWER_WIDTH-1:0] capture_power;
  logic [OBS_POWER_WIDTH-1:0] pair_peak;
  reject_e verdict;
  logic power_clk;
  logic sat_clk;
  logic dc_clk;

  // capture writes and ram sources, registered next to the macros
  source_t source_next;
  source_t ref_source_q;
  source_t obs_source_q;
  logic ref_capture_write_q;
  logic [WORD_WIDTH-1:0] ref_capture_addr_q;
  logic [CAP_DATA_WIDTH-1:0] ref_capture_data_q;
  logic obs_capture_write_q;
  logic [WORD_WIDTH-1:0] obs_capture_addr_q;
  logic [CAP_DATA_WIDTH-1:0] obs_capture_data_q;

  // capture rams
  logic ref_enable;
  logic ref_write;
  logic [WORD_WIDTH-1:0] ref_addr;
  logic [CAP_DATA_WIDTH-1:0] ref_wdata;
  logic [CAP_DATA_WIDTH-1:0] ref_rdata;
  logic [CAP_DATA_WIDTH-1:0] ref_rdata_q;
  logic obs_enable;
  logic obs_write;
  logic [WORD_WIDTH-1:0] obs_addr;
  logic [CAP_DATA_WIDTH-1:0] obs_wdata;
  logic [CAP_DATA_WIDTH-1:0] obs_rdata;
  logic [CAP_DATA_WIDTH-1:0] obs_rdata_q;
  logic [CAP_DATA_WIDTH-1:0] capture_obs_wdata;

  // window
  logic window_owner_q;
  logic window_issue;
  logic window_which;
  logic [WORD_WIDTH-1:0] window_word;
  logic [1:0] window_read_q;
  logic window_error_q;
  logic window_which_q;
  logic window_half_q;
  logic [CAP_DATA_WIDTH-1:0] window_word_data;

  hmp_reset_leaves #(
      .LEAVES(LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign capture_rst_n = leaf_rst_n[LEAF_CAPTURE];

  hmp_adapt_seq u_seq (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_SEQUENCER]),
      .adapt_start(cfg.adapt_start),
      .build_start(cfg.build_start),
      .abort(cfg.abort),
      .iter_count(cfg.iter_count),
      .settle(cfg.settle),
      .restart_limit(cfg.restart_limit),
      .guard_unity(cfg.guard_unity),
      .guard_tripped(cfg.guard_tripped),
      .vec_init(cfg.vec_init),
      .tdd_tx_on(tdd_tx_on),
      .capture_arm(capture_arm),
      .capture_active(capture_active),
      .capture_discard(capture_discard_q),
      .capture_end(capture_end_q),
      .capture_verdict(capture_verdict_q),
      .align_phase(align_phase),
      .gram_phase(gram_phase),
      .solve_phase(solve_phase),
      .build_phase(build_phase),
      .adapt_busy(cfg.adapt_busy),
      .build_busy(cfg.build_busy),
      .phase(cfg.phase),
      .next_phase(next_phase),
      .iteration(cfg.iteration),
      .adapt_done(cfg.adapt_done),
      .adapt_reject(cfg.adapt_reject),
      .reason(cfg.reason),
      .restart(cfg.restart),
      .cycles(cfg.cycles)
  );

  // capture window at port timing, span counts cycles from the first pair
  assign half_delay = SPAN_WIDTH'(cfg.obs_delay[OBS_DELAY_WIDTH-1:1]);
  assign capture_first = capture_arm && (cap_state_q == CAP_IDLE) && ref_in.valid;
  assign capture_running = capture_first || (capture_arm && cap_state_q == CAP_RUN);
  assign capture_active = capture_running;
  assign obs_index = span_q - half_delay;
  assign ref_take = capture_running && (span_q < SPAN_WIDTH'(WORDS));
  assign obs_take = capture_running && (span_q >= half_delay) && (obs_index <= LAST_WORD);
  assign obs_last = obs_take && (obs_index == LAST_WORD);
  assign abandon = capture_running && !(tdd_tx_on && obs_valid && ref_in.valid);
  assign flush = abandon || !capture_arm;

  always_ff @(posedge clk) begin
    if (!capture_rst_n) begin
      cap_state_q <= CAP_IDLE;
      span_q <= '0;
      drain_q <= '0;
      capture_discard_q <= 1'b0;
      capture_end_q <= 1'b0;
      capture_verdict_q <= REJECT_NONE;
    end else begin
      capture_discard_q <= 1'b0;
      capture_end_q <= 1'b0;
      if (!capture_arm) begin
        cap_state_q <= CAP_IDLE;
        span_q <= '0;
      end else begin
        unique case (cap_state_q)
          CAP_IDLE, CAP_RUN: begin
            if (abandon) begin
              cap_state_q <= CAP_HOLD;
              capture_discard_q <= 1'b1;
            end else if (obs_last) begin
              cap_state_q <= CAP_DRAIN;
              drain_q <= 2'(DRAIN_CYCLES);
            end else if (capture_running) begin
              cap_state_q <= CAP_RUN;
              span_q <= span_q + 1'b1;
            end
          end
          CAP_DRAIN: begin
            if (drain_q == '0) begin
              cap_state_q <= CAP_HOLD;
              capture_end_q <= 1'b1;
              capture_verdict_q <= verdict;
            end else begin
              drain_q <= drain_q - 1'b1;
            end
          end
          default: cap_state_q <= CAP_HOLD;
        endcase
      end
    end
  end

  // raw observation pair
  always_ff @(posedge clk) begin
    if (!capture_rst_n) begin
      raw_valid_q  <= 1'b0;
      raw_frozen_q <= 1'b0;
      raw_take_q   <= 1'b0;
    end else begin
      raw_valid_q  <= obs_valid;
      raw_frozen_q <= capture_running;
      raw_take_q   <= obs_take && !flush;
    end
  end

  always_ff @(posedge clk) begin
    raw_q <= obs_data;
    raw_addr_q <= obs_index[WORD_WIDTH-1:0];
  end

  // dc estimate, updated once per pair outside a capture
  // The gate must stay open while the estimate is cleared, or a disable without a pair would
  // leave the old estimate in place.
  hmp_clock_gate u_dc_gate (
      .clk(clk),
      .enable(!capture_rst_n || !cfg.dc_enable || (raw_valid_q && !raw_frozen_q)),
      .gated_clk(dc_clk)
  );

  for (genvar part = 0; part < 2; part++) begin : g_dc
    logic signed [DC_WIDTH:0] dc_wide;
    logic signed [DC_WIDTH:0] pair_mean;
    logic signed [DC_WIDTH:0] step;

    assign dc_wide = (DC_WIDTH + 1)'(dc_q[part]);
    assign pair_mean = ((DC_WIDTH + 1)'(raw_q[0][part]) + (DC_WIDTH + 1)'(raw_q[1][part])) <<< (DC_FRAC - 1);
    assign step = (pair_mean - dc_wide) >>> cfg.dc_shift;
    assign dc_round[part] = (OBS_WIDTH + 1)'((dc_wide + DC_HALF) >>> DC_FRAC);

    always_ff @(posedge dc_clk) begin
      if (!capture_rst_n || !cfg.dc_enable) begin
        dc_q[part] <= '0;
      end else begin
        dc_q[part] <= DC_WIDTH'(dc_wide + step);
      end
    end
  end

  // corrected pair and saturation flags
  always_ff @(posedge clk) begin
    if (!capture_rst_n) begin
      corr_take_q <= 1'b0;
    end else begin
      corr_take_q <= raw_take_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    corr_addr_q <= raw_addr_q;
    for (int lane = 0; lane < LANES; lane++) begin
      logic saturated;
      saturated = 1'b0;
      for (int part = 0; part < 2; part++) begin
        logic signed [OBS_WIDTH+1:0] difference;
        difference = (OBS_WIDTH + 2)'(raw_q[lane][part]) - (OBS_WIDTH + 2)'(dc_round[part]);
        if (difference > (OBS_WIDTH + 2)'(OBS_MAX)) begin
          corr_q[lane][part] <= OBS_MAX;
        end else if (difference < (OBS_WIDTH + 2)'(OBS_MIN)) begin
          corr_q[lane][part] <= OBS_MIN;
        end else begin
          corr_q[lane][part] <= OBS_WIDTH'(difference);
        end
        if (raw_q[lane][part] == OBS_MAX || raw_q[lane][part] <= OBS_MIN) begin
          saturated = 1'b1;
        end
      end
      corr_sat_q[lane] <= saturated;
    end
  end

  // sample powers
  always_ff @(posedge clk) begin
    if (!capture_rst_n) begin
      power_take_q <= 1'b0;
    end else begin
      power_take_q <= corr_take_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_q[lane] <= (SQUARE_WIDTH + 1)'(magnitude_square(corr_q[lane][0])) +
          (SQUARE_WIDTH + 1)'(magnitude_square(corr_q[lane][1]));
    end
  end

  // capture statistics, cleared with the first pair
  assign pair_peak = (power_q[1] > power_q[0]) ? OBS_POWER_WIDTH'(power_q[1]) : OBS_POWER_WIDTH'(power_q[0]);
  assign capture_power = OBS_POWER_WIDTH'(power_sum_q >> CAPTURE_LOG2);

  // the statistics hold from the end of one capture to the start of the next
  hmp_clock_gate u_power_gate (
      .clk(clk),
      .enable(!capture_rst_n || capture_first || power_take_q),
      .gated_clk(power_clk)
  );

  hmp_clock_gate u_sat_gate (
      .clk(clk),
      .enable(!capture_rst_n || capture_first || corr_take_q),
      .gated_clk(sat_clk)
  );

  always_ff @(posedge power_clk) begin
    if (!capture_rst_n || capture_first) begin
      power_sum_q <= '0;
      peak_q <= '0;
    end else begin
      power_sum_q <= power_sum_q + ACC_POWER_WIDTH'(power_q[0]) + ACC_POWER_WIDTH'(power_q[1]);
      if (pair_peak > peak_q) begin
        peak_q <= pair_peak;
      end
    end
  end

  always_ff @(posedge sat_clk) begin
    if (!capture_rst_n || capture_first) begin
      sat_count_q <= '0;
    end else begin
      sat_count_q <= sat_count_q + SAT_COUNT_WIDTH'(corr_sat_q[0]) + SAT_COUNT_WIDTH'(corr_sat_q[1]);
    end
  end

  always_comb begin
    if (SAT_FIELD_WIDTH'(sat_count_q) > cfg.sat_limit) begin
      verdict = REJECT_SATURATED;
    end else if (capture_power < cfg.silent_limit) begin
      verdict = REJECT_SILENT;
    end else begin
      verdict = REJECT_NONE;
    end
  end

  assign cfg.capture_start = capture_first;
  assign cfg.capture_power = capture_power;
  assign cfg.capture_peak  = peak_q;
  assign cfg.capture_sat   = SAT_FIELD_WIDTH'(sat_count_q);

  // stored observation, sign-extended to 16 bits
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        capture_obs_wdata[lane*IQ_WIDTH+part*SAMPLE_WIDTH+:SAMPLE_WIDTH] =
            SAMPLE_WIDTH'(corr_q[lane][part]);
      end
    end
  end

  // ram sources follow the phase
  always_comb begin
    source_next = '0;
    if (capture_rst_n) begin
      unique case (next_phase)
        PHASE_CAPTURE: source_next[SOURCE_CAPTURE] = 1'b1;
        PHASE_ALIGN: source_next[SOURCE_ALIGN] = 1'b1;
        PHASE_ACCUM: source_next[SOURCE_GRAM] = 1'b1;
        PHASE_WAIT: begin
        end
        default: source_next[SOURCE_WINDOW] = 1'b1;
      endcase
    end else begin
      source_next[SOURCE_WINDOW] = 1'b1;
    end
  end

  // The sources are decoded from the next phase into one register per macro, and the capture
  // writes are registered, so the macro pins see registers and a multiplexer only. A capture
  // write that lands after its phase has ended is dropped, and its capture is void by then.
  hmp_keep_reg #(
      .WIDTH($bits(source_t))
  ) u_ref_source (
      .clk(clk),
      .d  (source_next),
      .q  (ref_source_q)
  );

  hmp_keep_reg #(
      .WIDTH($bits(source_t))
  ) u_obs_source (
      .clk(clk),
      .d  (source_next),
      .q  (obs_source_q)
  );

  always_ff @(posedge clk) begin
    if (!capture_rst_n) begin
      window_owner_q <= 1'b1;
      ref_capture_write_q <= 1'b0;
      obs_capture_write_q <= 1'b0;
    end else begin
      window_owner_q <= source_next[SOURCE_WINDOW];
      ref_capture_write_q <= ref_take;
      obs_capture_write_q <= corr_take_q;
    end
  end

  always_ff @(posedge clk) begin
    ref_capture_addr_q <= span_q[WORD_WIDTH-1:0];
    ref_capture_data_q <= ref_in.data;
    obs_capture_addr_q <= corr_addr_q;
    obs_capture_data_q <= capture_obs_wdata;
  end

  assign window_which = cap_win.addr[WINDOW_WHICH_BIT];
  assign window_word  = cap_win.addr[WORD_WIDTH:1];

  always_comb begin
    ref_enable = 1'b0;
    ref_write  = 1'b0;
    ref_addr   = '0;
    ref_wdata  = ref_capture_data_q;
    if (ref_source_q[SOURCE_CAPTURE]) begin
      ref_enable = ref_capture_write_q;
      ref_write  = 1'b1;
      ref_addr   = ref_capture_addr_q;
    end
    if (ref_source_q[SOURCE_ALIGN]) begin
      ref_enable = align_ref_ram.enable;
      ref_write  = align_ref_ram.write;
      ref_addr   = align_ref_ram.addr[WORD_WIDTH-1:0];
      ref_wdata  = align_ref_ram.wdata;
    end
    if (ref_source_q[SOURCE_GRAM]) begin
      ref_enable = gram_ref_ram.enable;
      ref_write  = gram_ref_ram.write;
      ref_addr   = gram_ref_ram.addr[WORD_WIDTH-1:0];
      ref_wdata  = gram_ref_ram.wdata;
    end
    if (ref_source_q[SOURCE_WINDOW]) begin
      ref_enable = window_issue && !window_which;
      ref_addr   = window_word;
    end
  end

  always_comb begin
    obs_enable = 1'b0;
    obs_write  = 1'b0;
    obs_addr   = '0;
    obs_wdata  = obs_capture_data_q;
    if (obs_source_q[SOURCE_CAPTURE]) begin
      obs_enable = obs_capture_write_q;
      obs_write  = 1'b1;
      obs_addr   = obs_capture_addr_q;
    end
    if (obs_source_q[SOURCE_ALIGN]) begin
      obs_enable = align_obs_ram.enable;
      obs_write  = align_obs_ram.write;
      obs_addr   = align_obs_ram.addr[WORD_WIDTH-1:0];
      obs_wdata  = align_obs_ram.wdata;
    end
    if (obs_source_q[SOURCE_GRAM]) begin
      obs_enable = gram_obs_ram.enable;
      obs_write  = gram_obs_ram.write;
      obs_addr   = gram_obs_ram.addr[WORD_WIDTH-1:0];
      obs_wdata  = gram_obs_ram.wdata;
    end
    if (obs_source_q[SOURCE_WINDOW]) begin
      obs_enable = window_issue && window_which;
      obs_addr   = window_word;
    end
  end

  hmp_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(CAP_DATA_WIDTH)
  ) u_ref_ram (
      .clk(clk),
      .enable(ref_enable),
      .write(ref_write),
      .addr(ref_addr),
      .wdata(ref_wdata),
      .wmask('1),
      .rdata(ref_rdata)
  );

  hmp_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(CAP_DATA_WIDTH)
  ) u_obs_ram (
      .clk(clk),
      .enable(obs_enable),
      .write(obs_write),
      .addr(obs_addr),
      .wdata(obs_wdata),
      .wmask('1),
      .rdata(obs_rdata)
  );

  // macro outputs are registered before any logic
  always_ff @(posedge clk) begin
    ref_rdata_q <= ref_rdata;
    obs_rdata_q <= obs_rdata;
  end

  assign align_ref_ram.rdata = ref_rdata_q;
  assign align_obs_ram.rdata = obs_rdata_q;
  assign gram_ref_ram.rdata = ref_rdata_q;
  assign gram_obs_ram.rdata = obs_rdata_q;

  // capture window, one read in flight and an answer two cycles after it
  assign window_issue = cap_win.req && !cap_win.write && window_owner_q && (window_read_q == '0)
      && !window_error_q;

  always_ff @(posedge clk) begin
    if (!capture_rst_n) begin
      window_read_q  <= '0;
      window_error_q <= 1'b0;
      window_which_q <= 1'b0;
      window_half_q  <= 1'b0;
    end else begin
      window_read_q <= {window_read_q[0], window_issue};
      window_error_q <= cap_win.req && (cap_win.write || !window_owner_q) && (window_read_q == '0)
          && !window_error_q;
      if (window_issue) begin
        window_which_q <= window_which;
        window_half_q  <= cap_win.addr[0];
      end
    end
  end

  assign window_word_data = window_which_q ? obs_rdata_q : ref_rdata_q;
  assign cap_win.ack = window_read_q[1] || window_error_q;
  assign cap_win.err = window_error_q;
  assign cap_win.rdata = window_read_q[1]
      ? window_word_data[(window_half_q ? IQ_WIDTH : 0)+:IQ_WIDTH] : '0;

  logic unused_inputs;
  assign unused_inputs = ^{
    ref_in.mark,
    cfg.obs_delay[0],
    cap_win.wdata,
    cap_win.addr,
    align_ref_ram.addr,
    align_obs_ram.addr,
    gram_ref_ram.addr,
    gram_obs_ram.addr,
    obs_index
  };

endmodule
