module hmp_regs #(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned MEM_DEPTH = 4,
    parameter int unsigned LUT_ENTRIES = 32,
    parameter int unsigned NUM_CPG = 4,
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,

    // apb4
    input logic [hmp_pkg::APB_ADDR_WIDTH-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [hmp_pkg::APB_DATA_WIDTH-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,

    input logic frame_strobe,

    hmp_car_cfg_if.regs car_cfg,
    hmp_cfr_cfg_if.regs cfr1_cfg,
    hmp_cfr_cfg_if.regs cfr2_cfg,
    hmp_dpd_cfg_if.regs dpd_cfg,
    hmp_guard_cfg_if.regs guard_cfg,
    hmp_win_if.master lut_win,
    hmp_win_if.master pulse1_win,
    hmp_win_if.master pulse2_win,
    hmp_adapt_cfg_if.regs adapt_cfg,
    hmp_win_if.master coef_win,
    hmp_win_if.master cap_win,
    hmp_win_if.master gram_win
);

  import hmp_pkg::*;

  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;
  localparam int unsigned CAPTURE_LOG2 = log2_ceil(CAPTURE_LEN);
  localparam int unsigned DATA_WIDTH = APB_DATA_WIDTH;
  localparam int unsigned TAP_WIDTH = 8;
  localparam logic [3:0] FULL_STROBE = 4'b1111;
  localparam int unsigned READ_GROUPS = 8;
  localparam int unsigned READ_WORDS = 16;
  localparam logic [COUNT_WIDTH-1:0] COUNT_MAX = '1;

  localparam logic [DATA_WIDTH-1:0] PARAMS_VALUE = {
    3'd0, 5'(CAPTURE_LOG2), 4'd0, 4'(NUM_CPG), 8'(LUT_ENTRIES), 4'(MEM_DEPTH), 4'(NUM_CARRIERS)
  };

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_HELD,
    APB_DONE
  } apb_state_e;

  typedef enum logic [2:0] {
    TARGET_LUT,
    TARGET_PULSE1,
    TARGET_PULSE2,
    TARGET_SWAP,
    TARGET_ADAPT
  } target_e;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_ARMED,
    COMMIT_IN_FLIGHT
  } commit_state_e;

  // wide registers on gated clocks
  typedef enum int unsigned {
    HELD_CAR0_FREQ,
    HELD_CAR1_FREQ,
    HELD_CAR0_GAIN,
    HELD_CAR1_GAIN,
    HELD_CFR1_THRESH,
    HELD_CFR2_THRESH,
    HELD_GAIN_OUT,
    HELD_DPD_SETTINGS,
    HELD_POWER_LIMIT,
    HELD_PEAK_LIMIT,
    HELD_PEAK_COUNT,
    HELD_RAMP_STEP,
    HELD_HIST_LEN,
    HELD_COUNT
  } held_e;

  localparam int unsigned HELD_WIDTH[HELD_COUNT] = '{
      PHASE_WIDTH,
      PHASE_WIDTH,
      SAMPLE_WIDTH,
      SAMPLE_WIDTH,
      THRESH_WIDTH,
      THRESH_WIDTH,
      SAMPLE_WIDTH,
      24,
      POWER_WIDTH,
      POWER_WIDTH,
      16,
      15,
      HIST_COUNT_WIDTH
  };
  localparam int unsigned HELD_LSB[HELD_COUNT] = '{0, 0, 0, 0, 0, 0, 0, 8, 0, 0, 0, 0, 0};
  localparam logic [DATA_WIDTH-1:0] HELD_RESET[HELD_COUNT] = '{
      '0,
      '0,
      DATA_WIDTH'(UNITY_GAIN),
      DATA_WIDTH'(UNITY_GAIN),
      DATA_WIDTH'({THRESH_WIDTH{1'b1}}),
      DATA_WIDTH'({THRESH_WIDTH{1'b1}}),
      DATA_WIDTH'(UNITY_GAIN),
      '0,
      DATA_WIDTH'({POWER_WIDTH{1'b1}}),
      DATA_WIDTH'({POWER_WIDTH{1'b1}}),
      '0,
      DATA_WIDTH'('h100),
      '0
  };

  logic [HELD_COUNT-1:0] held_write;

  // registered request and response
  apb_state_e apb_state_q;
  target_e target_q;
  target_e target_next;
  logic request_clk;
  logic capture;
  logic [APB_ADDR_WIDTH-1:0] addr_q;
  logic write_q;
  logic [DATA_WIDTH-1:0] wdata_q;
  logic [3:0] strobe_q;
  logic decoding;
  logic held_target;
  logic reg_accept;
  logic error_q;
  logic [DATA_WIDTH-1:0] rdata_q;
  logic aligned;
  logic strobe_ok;
  logic reg_space;
  logic lut_space;
  logic pulse_space;
  logic pulse_stage;
  logic [TAP_WIDTH-1:0] pulse_tap;
  logic [3:0] lut_branch;
  logic [5:0] lut_entry;
  logic lut_mapped;
  logic [APB_ADDR_WIDTH-1:0] reg_offset;
  logic bin_space;
  logic [READ_GROUPS-1:0] read_group_q;
  logic [READ_WORDS-1:0] read_word_q;

  // register decode
  logic reg_mapped;
  logic reg_writable;
  logic reg_committed;
  logic [DATA_WIDTH-1:0] reg_rdata;
  logic sel_ctrl;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_car_enable;
  logic sel_car0_freq;
  logic sel_car1_freq;
  logic sel_car0_gain;
  logic sel_car1_gain;
  logic sel_cfr_ctrl;
  logic sel_cfr1_thresh;
  logic sel_cfr2_thresh;
  logic sel_dpd_ctrl;
  logic sel_dpd_gout;
  logic sel_guard_ctrl;
  logic sel_power_limit;
  logic sel_peak_limit;
  logic sel_peak_count;
  logic sel_ramp_step;
  logic sel_hist_ctrl;
  logic sel_hist_len;

  // response
  logic commit_busy;
  logic ctrl_refused;
  logic dpd_ctrl_refused;
  logic guard_ctrl_refused;
  logic reg_refused;
  logic local_error;
  logic lut_request;
  logic pulse1_request;
  logic pulse2_request;
  logic swap_request;
  logic held_ack;
  logic held_error;
  logic [DATA_WIDTH-1:0] held_rdata;
  logic reg_write;

  // commit
  commit_state_e commit_state_q;
  logic frame_strobe_q;
  logic frame_edge;
  logic commit_write;
  logic commit_start_q;

  // committed shadows
  logic [1:0] car_enable_q;
  logic [1:0][PHASE_WIDTH-1:0] car_freq_q;
  logic [1:0][SAMPLE_WIDTH-1:0] car_gain_q;
  logic [CFR_STAGES-1:0] cfr_enable_q;
  logic [CFR_STAGES-1:0][THRESH_WIDTH-1:0] cfr_thresh_q;
  logic [SAMPLE_WIDTH-1:0] gain_out_q;
  logic [1:0] car_enable_mask;

  // direct registers
  logic dpd_enable_q;
  logic [7:0] iter_count_q;
  logic [15:0] mu_q;
  logic guard_enable_q;
  logic [4:0] window_log2_q;
  logic [POWER_WIDTH-1:0] power_limit_q;
  logic [POWER_WIDTH-1:0] peak_limit_q;
  logic [15:0] peak_count_q;
  logic [14:0] ramp_step_q;
  logic [4:0] hist_shift_q;
  logic hist_source_q;
  logic [HIST_COUNT_WIDTH-1:0] hist_len_q;
  logic hist_done_q;

  // status, interrupts and counters
  logic [CFR_STAGES-1:0] table_error;
  logic [CFR_STAGES-1:0] table_error_q;
  logic [CFR_STAGES-1:0] table_error_status_q;
  logic [CFR_STAGES-1:0] table_valid;
  logic [IRQ_COUNT-1:0] irq_event;
  logic [IRQ_COUNT-1:0] irq_clear;
  logic [IRQ_COUNT-1:0] irq_status_d;
  logic [IRQ_COUNT-1:0] irq_enable_d;
  logic [IRQ_COUNT-1:0] irq_status_q;
  logic [IRQ_COUNT-1:0] irq_enable_q;
  logic irq_q;
  logic clear_counters;
  logic guard_mute_q;
  logic guard_release_q;
  logic hist_start_q;
  logic [1:0] underflow;
  logic [1:0][COUNT_WIDTH-1:0] underflow_count_q;
  logic [STAMP_WIDTH-1:0] sample_count_q;
  logic [STAMP_WIDTH-1:0] sample_count_ahead_q;
  logic [STAMP_WIDTH-1:0] sample_count_next;
  logic [STAMP_WIDTH-1:0] commit_stamp_q;
  logic [STAMP_WIDTH-1:0] swap_stamp_q;
  logic [DATA_WIDTH-1:0] status_value;
  logic [DATA_WIDTH-1:0] dpd_status_value;
  logic [DATA_WIDTH-1:0] guard_status_value;

  // adaptation block and windows
  logic adapt_mapped;
  logic adapt_writable;
  logic adapt_refused;
  logic [DATA_WIDTH-1:0] adapt_rdata;
  logic adapt_active;
  logic adapt_dpd_refused;
  logic adapt_win_space;
  logic adapt_win_refused;
  logic adapt_win_request;
  logic adapt_win_ack;
  logic adapt_win_err;
  logic [DATA_WIDTH-1:0] adapt_win_rdata;
  logic dpd_ctrl_accept;

  // the request is taken from the setup phase, so penable is not needed
  logic unused_inputs;
  assign unused_inputs = ^{pprot, penable};

  // request register, loaded in the setup phase
  assign capture = (apb_state_q == APB_IDLE) && psel;

  hmp_clock_gate u_request_gate (
      .clk(clk),
      .enable(capture),
      .gated_clk(request_clk)
  );

  always_ff @(posedge request_clk) begin
    addr_q   <= paddr;
    write_q  <= pwrite;
    wdata_q  <= pwdata;
    strobe_q <= pstrb;
  end

  // Read selects are decoded from the setup-phase address, so the read multiplexer in the
  // decode cycle is a flat and-or. A register at offset a is selected by group a[8:6] and
  // word a[5:2], and a misaligned or unmapped address selects nothing.
  always_ff @(posedge request_clk) begin
    for (int group = 0; group < READ_GROUPS; group++) begin
      read_group_q[group] <= (paddr[15:9] == '0) && (paddr[1:0] == 2'b00) &&
          (paddr[8:6] == 3'(group));
    end
    for (int word = 0; word < READ_WORDS; word++) begin
      read_word_q[word] <= paddr[5:2] == 4'(word);
    end
  end

  // address regions
  assign aligned = addr_q[1:0] == 2'b00;
  assign strobe_ok = strobe_q == FULL_STROBE;
  assign reg_space = addr_q[15:12] == 4'h0;
  assign lut_space = addr_q[15:12] == 4'h1;
  assign pulse_space = addr_q[15:11] == 5'b00100;
  assign pulse_stage = addr_q[10];
  assign pulse_tap = addr_q[9:2];
  assign lut_branch = addr_q[11:8];
  assign lut_entry = addr_q[7:2];
  assign lut_mapped = (32'(lut_branch) < BRANCHES) && (32'(lut_entry) < LUT_ENTRIES);
  assign reg_offset = {4'h0, addr_q[11:2], 2'b00};
  assign bin_space = addr_q[11:7] == 5'b00011;

  // status words
  assign table_error = {cfr2_cfg.table_error, cfr1_cfg.table_error};
  assign table_valid = {cfr2_cfg.table_valid, cfr1_cfg.table_valid};
  assign status_value = {
    22'd0,
    adapt_cfg.build_busy,
    adapt_cfg.adapt_busy,
    table_valid,
    table_error_status_q,
    dpd_cfg.active_valid,
    dpd_cfg.stale,
    commit_state_q == COMMIT_IN_FLIGHT,
    commit_state_q == COMMIT_ARMED
  };
  assign dpd_status_value = {
    24'd0, adapt_cfg.reason, 1'b0, dpd_enable_q, dpd_cfg.active_valid, dpd_cfg.stale
  };
  assign guard_status_value = {
    25'd0, guard_cfg.cause, guard_cfg.unity, guard_cfg.ramping, guard_cfg.muted, guard_cfg.tripped
  };

  // register decode
  always_comb begin
    reg_mapped = 1'b1;
    reg_writable = 1'b0;
    reg_committed = 1'b0;
    sel_ctrl = 1'b0;
    sel_irq_status = 1'b0;
    sel_irq_enable = 1'b0;
    sel_car_enable = 1'b0;
    sel_car0_freq = 1'b0;
    sel_car1_freq = 1'b0;
    sel_car0_gain = 1'b0;
    sel_car1_gain = 1'b0;
    sel_cfr_ctrl = 1'b0;
    sel_cfr1_thresh = 1'b0;
    sel_cfr2_thresh = 1'b0;
    sel_dpd_ctrl = 1'b0;
    sel_dpd_gout = 1'b0;
    sel_guard_ctrl = 1'b0;
    sel_power_limit = 1'b0;
    sel_peak_limit = 1'b0;
    sel_peak_count = 1'b0;
    sel_ramp_step = 1'b0;
    sel_hist_ctrl = 1'b0;
    sel_hist_len = 1'b0;
    if (!bin_space) begin
      case (reg_offset)
        REG_ID,
        REG_PARAMS,
        REG_STATUS,
        REG_SAMPLE_COUNT,
        REG_COMMIT_TS,
        REG_SWAP_TS,
        REG_UNDERFLOW0,
        REG_UNDERFLOW1,
        REG_CFR1_CLIP_COUNT,
        REG_CFR2_CLIP_COUNT,
        REG_DPD_STATUS,
        REG_DAC_SAT_COUNT,
        REG_GUARD_STATUS,
        REG_GUARD_TRIP_COUNT,
        REG_HIST_STATUS,
        REG_HIST_TS: begin
          reg_writable = 1'b0;
        end
        REG_CTRL: begin
          sel_ctrl = 1'b1;
          reg_writable = 1'b1;
        end
        REG_IRQ_STATUS: begin
          sel_irq_status = 1'b1;
          reg_writable   = 1'b1;
        end
        REG_IRQ_ENABLE: begin
          sel_irq_enable = 1'b1;
          reg_writable   = 1'b1;
        end
        REG_CAR_ENABLE: begin
          sel_car_enable = 1'b1;
          reg_writable   = 1'b1;
          reg_committed  = 1'b1;
        end
        REG_CAR0_FREQ: begin
          sel_car0_freq = 1'b1;
          reg_writable  = 1'b1;
          reg_committed = 1'b1;
        end
        REG_CAR1_FREQ: begin
          sel_car1_freq = 1'b1;
          reg_writable  = 1'b1;
          reg_committed = 1'b1;
        end
        REG_CAR0_GAIN: begin
          sel_car0_gain = 1'b1;
          reg_writable  = 1'b1;
          reg_committed = 1'b1;
        end
        REG_CAR1_GAIN: begin
          sel_car1_gain = 1'b1;
          reg_writable  = 1'b1;
          reg_committed = 1'b1;
        end
        REG_CFR_CTRL: begin
          sel_cfr_ctrl  = 1'b1;
          reg_writable  = 1'b1;
          reg_committed = 1'b1;
        end
        REG_CFR1_THRESH: begin
          sel_cfr1_thresh = 1'b1;
          reg_writable = 1'b1;
          reg_committed = 1'b1;
        end
        REG_CFR2_THRESH: begin
          sel_cfr2_thresh = 1'b1;
          reg_writable = 1'b1;
          reg_committed = 1'b1;
        end
        REG_DPD_CTRL: begin
          sel_dpd_ctrl = 1'b1;
          reg_writable = 1'b1;
        end
        REG_DPD_GOUT: begin
          sel_dpd_gout  = 1'b1;
          reg_writable  = 1'b1;
          reg_committed = 1'b1;
        end
        REG_GUARD_CTRL: begin
          sel_guard_ctrl = 1'b1;
          reg_writable   = 1'b1;
        end
        REG_GUARD_POWER_LIMIT: begin
          sel_power_limit = 1'b1;
          reg_writable = 1'b1;
        end
        REG_GUARD_PEAK_LIMIT: begin
          sel_peak_limit = 1'b1;
          reg_writable   = 1'b1;
        end
        REG_GUARD_PEAK_COUNT: begin
          sel_peak_count = 1'b1;
          reg_writable   = 1'b1;
        end
        REG_GUARD_RAMP_STEP: begin
          sel_ramp_step = 1'b1;
          reg_writable  = 1'b1;
        end
        REG_HIST_CTRL: begin
          sel_hist_ctrl = 1'b1;
          reg_writable  = 1'b1;
        end
        REG_HIST_LEN: begin
          sel_hist_len = 1'b1;
          reg_writable = 1'b1;
        end
        default: begin
          reg_mapped   = adapt_mapped;
          reg_writable = adapt_writable;
        end
      endcase
    end
  end

  // read multiplexer
  function automatic logic [DATA_WIDTH-1:0] read_term(
      logic [READ_GROUPS-1:0] group, logic [READ_WORDS-1:0] word, logic [8:2] offset,
      logic [DATA_WIDTH-1:0] value);
    return (group[offset[8:6]] && word[offset[5:2]]) ? value : '0;
  endfunction

  always_comb begin
    reg_rdata = adapt_rdata;
    reg_rdata |= read_term(read_group_q, read_word_q, REG_ID[8:2], ID_VALUE);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_PARAMS[8:2], PARAMS_VALUE);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_STATUS[8:2], status_value);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_IRQ_STATUS[8:2], 32'(irq_status_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_IRQ_ENABLE[8:2], 32'(irq_enable_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_SAMPLE_COUNT[8:2], sample_count_next);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_COMMIT_TS[8:2], commit_stamp_q);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_SWAP_TS[8:2], swap_stamp_q);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_UNDERFLOW0[8:2], underflow_count_q[0]);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_UNDERFLOW1[8:2], underflow_count_q[1]);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CAR_ENABLE[8:2], 32'(car_enable_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CAR0_FREQ[8:2], car_freq_q[0]);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CAR1_FREQ[8:2], car_freq_q[1]);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CAR0_GAIN[8:2], 32'(car_gain_q[0]));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CAR1_GAIN[8:2], 32'(car_gain_q[1]));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CFR_CTRL[8:2], 32'(cfr_enable_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CFR1_THRESH[8:2], 32'(cfr_thresh_q[0]));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_CFR2_THRESH[8:2], 32'(cfr_thresh_q[1]));
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_CFR1_CLIP_COUNT[8:2], guard_cfg.clip_count[0]
    );
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_CFR2_CLIP_COUNT[8:2], guard_cfg.clip_count[1]
    );
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_DPD_CTRL[8:2], {mu_q, iter_count_q, 7'd0, dpd_enable_q}
    );
    reg_rdata |= read_term(read_group_q, read_word_q, REG_DPD_GOUT[8:2], 32'(gain_out_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_DPD_STATUS[8:2], dpd_status_value);
    reg_rdata |= read_term(read_group_q, read_word_q, REG_DAC_SAT_COUNT[8:2], guard_cfg.sat_count);
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_GUARD_CTRL[8:2], {19'd0, window_log2_q, 7'd0, guard_enable_q}
    );
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_GUARD_POWER_LIMIT[8:2], 32'(power_limit_q)
    );
    reg_rdata |= read_term(read_group_q, read_word_q, REG_GUARD_PEAK_LIMIT[8:2], 32'(peak_limit_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_GUARD_PEAK_COUNT[8:2], 32'(peak_count_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_GUARD_RAMP_STEP[8:2], 32'(ramp_step_q));
    reg_rdata |= read_term(read_group_q, read_word_q, REG_GUARD_STATUS[8:2], guard_status_value);
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_GUARD_TRIP_COUNT[8:2], guard_cfg.trip_count
    );
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_HIST_CTRL[8:2], {23'd0, hist_source_q, 3'd0, hist_shift_q}
    );
    reg_rdata |= read_term(read_group_q, read_word_q, REG_HIST_LEN[8:2], 32'(hist_len_q));
    reg_rdata |= read_term(
        read_group_q, read_word_q, REG_HIST_STATUS[8:2], {30'd0, guard_cfg.hist_busy, hist_done_q}
    );
    reg_rdata |= read_term(read_group_q, read_word_q, REG_HIST_TS[8:2], guard_cfg.hist_stamp);
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      reg_rdata |= read_term(read_group_q, read_word_q, REG_HIST_BIN0[8:2] + 7'(bin),
                             32'(guard_cfg.hist_bins[bin]));
    end
  end

  // refusals, none of which has a side effect
  assign commit_busy = commit_state_q != COMMIT_IDLE;
  assign ctrl_refused = sel_ctrl && wdata_q[CTRL_COMMIT_BIT] && commit_busy;
  assign dpd_ctrl_refused = sel_dpd_ctrl && (adapt_dpd_refused
      || (wdata_q[DPD_ENABLE_BIT] && !dpd_cfg.active_valid)
      || (wdata_q[DPD_LUT_SWAP_BIT] && dpd_cfg.stale));
  assign guard_ctrl_refused = sel_guard_ctrl && wdata_q[GUARD_MUTE_BIT] && wdata_q[GUARD_RELEASE_BIT];
  assign reg_refused = !reg_mapped || (write_q && (!reg_writable || (reg_committed && commit_busy)
      || ctrl_refused || dpd_ctrl_refused || guard_ctrl_refused || adapt_refused));

  always_comb begin
    local_error = 1'b1;
    if (!aligned || (write_q && !strobe_ok)) begin
      local_error = 1'b1;
    end else if (reg_space) begin
      local_error = reg_refused;
    end else if (lut_space) begin
      local_error = !write_q || !lut_mapped || adapt_active;
    end else if (pulse_space) begin
      local_error = (pulse_tap == TAP_WIDTH'(PULSE_TAPS)) || (write_q && commit_busy);
    end else if (adapt_win_space) begin
      local_error = adapt_win_refused;
    end
  end

  // decode in the cycle after the setup phase, answer in the next, or hold for the owner
  assign decoding   = apb_state_q == APB_DECODE;
  assign reg_accept = decoding && !local_error && write_q && reg_space;

  always_comb begin
    held_target = !local_error;
    target_next = TARGET_LUT;
    if (lut_space) begin
      target_next = TARGET_LUT;
    end else if (pulse_space) begin
      target_next = pulse_stage ? TARGET_PULSE2 : TARGET_PULSE1;
    end else if (adapt_win_space) begin
      target_next = TARGET_ADAPT;
    end else if (reg_space && sel_dpd_ctrl && write_q && wdata_q[DPD_LUT_SWAP_BIT]) begin
      target_next = TARGET_SWAP;
    end else begin
      held_target = 1'b0;
    end
  end

  assign lut_request = (apb_state_q == APB_HELD) && (target_q == TARGET_LUT);
  assign pulse1_request = (apb_state_q == APB_HELD) && (target_q == TARGET_PULSE1);
  assign pulse2_request = (apb_state_q == APB_HELD) && (target_q == TARGET_PULSE2);
  assign swap_request = (apb_state_q == APB_HELD) && (target_q == TARGET_SWAP);
  assign adapt_win_request = (apb_state_q == APB_HELD) && (target_q == TARGET_ADAPT);

  assign lut_win.req = lut_request;
  assign lut_win.write = write_q;
  assign lut_win.addr = WIN_ADDR_WIDTH'({lut_branch, lut_entry});
  assign lut_win.wdata = wdata_q;
  assign pulse1_win.req = pulse1_request;
  assign pulse1_win.write = write_q;
  assign pulse1_win.addr = WIN_ADDR_WIDTH'(pulse_tap);
  assign pulse1_win.wdata = wdata_q;
  assign pulse2_win.req = pulse2_request;
  assign pulse2_win.write = write_q;
  assign pulse2_win.addr = WIN_ADDR_WIDTH'(pulse_tap);
  assign pulse2_win.wdata = wdata_q;
  assign dpd_cfg.swap_req = swap_request;

  always_comb begin
    held_ack   = 1'b0;
    held_error = 1'b0;
    held_rdata = '0;
    unique case (target_q)
      TARGET_LUT: begin
        held_ack   = lut_win.ack;
        held_error = lut_win.err;
        held_rdata = lut_win.rdata;
      end
      TARGET_PULSE1: begin
        held_ack   = pulse1_win.ack;
        held_error = pulse1_win.err;
        held_rdata = pulse1_win.rdata;
      end
      TARGET_PULSE2: begin
        held_ack   = pulse2_win.ack;
        held_error = pulse2_win.err;
        held_rdata = pulse2_win.rdata;
      end
      TARGET_SWAP: begin
        held_ack = dpd_cfg.swap_ack;
      end
      TARGET_ADAPT: begin
        held_ack   = adapt_win_ack;
        held_error = adapt_win_err;
        held_rdata = adapt_win_rdata;
      end
      default: held_ack = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      target_q <= TARGET_LUT;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      rdata_q <= '0;
      unique case (apb_state_q)
        APB_IDLE: begin
          if (psel) begin
            apb_state_q <= APB_DECODE;
          end
        end
        APB_DECODE: begin
          error_q  <= local_error;
          target_q <= target_next;
          if (held_target) begin
            apb_state_q <= APB_HELD;
          end else begin
            apb_state_q <= APB_DONE;
          end
          // a window or refused read selects no register, so it loads zero
          if (!write_q) begin
            rdata_q <= reg_rdata;
          end
        end
        APB_HELD: begin
          if (held_ack) begin
            apb_state_q <= APB_DONE;
            error_q <= held_error;
            if (!held_error && !write_q) begin
              rdata_q <= held_rdata;
            end
          end
        end
        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  // the ports show reset values in every cycle of the unit's reset
  assign pready = (apb_state_q == APB_DONE) && rst_n;
  assign pslverr = pready && error_q;
  assign prdata = rst_n ? rdata_q : '0;
  assign reg_write = (apb_state_q == APB_DONE) && !error_q && write_q && reg_space;

  // commit sequence
  assign frame_edge = frame_strobe && !frame_strobe_q;
  assign commit_write = reg_write && sel_ctrl && wdata_q[CTRL_COMMIT_BIT];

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
          if (dpd_cfg.commit_done) begin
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
        car_enable_q <= wdata_q[1:0] & car_enable_mask;
      end
      if (sel_cfr_ctrl) begin
        cfr_enable_q <= wdata_q[CFR_STAGES-1:0];
      end
    end
  end

  // wide registers that hold between writes, each on its own gated clock
  always_comb begin
    held_write = '0;
    held_write[HELD_CAR0_FREQ] = reg_write && sel_car0_freq;
    held_write[HELD_CAR1_FREQ] = reg_write && sel_car1_freq;
    held_write[HELD_CAR0_GAIN] = reg_write && sel_car0_gain;
    held_write[HELD_CAR1_GAIN] = reg_write && sel_car1_gain;
    held_write[HELD_CFR1_THRESH] = reg_write && sel_cfr1_thresh;
    held_write[HELD_CFR2_THRESH] = reg_write && sel_cfr2_thresh;
    held_write[HELD_GAIN_OUT] = reg_write && sel_dpd_gout;
    held_write[HELD_DPD_SETTINGS] = reg_write && sel_dpd_ctrl && !adapt_active;
    held_write[HELD_POWER_LIMIT] = reg_write && sel_power_limit;
    held_write[HELD_PEAK_LIMIT] = reg_write && sel_peak_limit;
    held_write[HELD_PEAK_COUNT] = reg_write && sel_peak_count;
    held_write[HELD_RAMP_STEP] = reg_write && sel_ramp_step;
    held_write[HELD_HIST_LEN] = reg_write && sel_hist_len;
  end

  for (genvar field = 0; field < HELD_COUNT; field++) begin : g_held
    localparam int unsigned WIDTH = HELD_WIDTH[field];
    localparam int unsigned LSB = HELD_LSB[field];

    logic gated_clk;
    logic [WIDTH-1:0] value_q;

    hmp_clock_gate u_gate (
        .clk(clk),
        .enable(held_write[field] || !rst_n),
        .gated_clk(gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      if (!rst_n) begin
        value_q <= HELD_RESET[field][WIDTH-1:0];
      end else begin
        value_q <= wdata_q[LSB+:WIDTH];
      end
    end
  end

  assign car_freq_q = {g_held[HELD_CAR1_FREQ].value_q, g_held[HELD_CAR0_FREQ].value_q};
  assign car_gain_q = {g_held[HELD_CAR1_GAIN].value_q, g_held[HELD_CAR0_GAIN].value_q};
  assign cfr_thresh_q = {g_held[HELD_CFR2_THRESH].value_q, g_held[HELD_CFR1_THRESH].value_q};
  assign gain_out_q = g_held[HELD_GAIN_OUT].value_q;
  assign {mu_q, iter_count_q} = g_held[HELD_DPD_SETTINGS].value_q;
  assign power_limit_q = g_held[HELD_POWER_LIMIT].value_q;
  assign peak_limit_q = g_held[HELD_PEAK_LIMIT].value_q;
  assign peak_count_q = g_held[HELD_PEAK_COUNT].value_q;
  assign ramp_step_q = g_held[HELD_RAMP_STEP].value_q;
  assign hist_len_q = g_held[HELD_HIST_LEN].value_q;

  assign car_cfg.commit_start = commit_start_q;
  assign car_cfg.enable = car_enable_q[NUM_CARRIERS-1:0];
  assign car_cfg.freq = car_freq_q[NUM_CARRIERS-1:0];
  assign car_cfg.gain = car_gain_q[NUM_CARRIERS-1:0];
  assign cfr1_cfg.enable = cfr_enable_q[0];
  assign cfr1_cfg.thresh = cfr_thresh_q[0];
  assign cfr2_cfg.enable = cfr_enable_q[1];
  assign cfr2_cfg.thresh = cfr_thresh_q[1];
  assign dpd_cfg.gain_out = gain_out_q;

  // dpd and guard controls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dpd_enable_q   <= 1'b0;
      guard_enable_q <= 1'b0;
      window_log2_q  <= '0;
      hist_shift_q   <= '0;
      hist_source_q  <= 1'b0;
    end else if (reg_write) begin
      if (sel_dpd_ctrl) begin
        dpd_enable_q <= wdata_q[DPD_ENABLE_BIT];
      end
      if (sel_guard_ctrl) begin
        guard_enable_q <= wdata_q[GUARD_ENABLE_BIT];
        window_log2_q  <= wdata_q[12:8];
      end
      if (sel_hist_ctrl) begin
        hist_shift_q  <= wdata_q[4:0];
        hist_source_q <= wdata_q[HIST_SRC_BIT];
      end
    end
  end

  assign dpd_cfg.enable = dpd_enable_q;

  // action strobes, registered from the decode so they are high in the completing cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_counters  <= 1'b0;
      guard_mute_q    <= 1'b0;
      guard_release_q <= 1'b0;
      hist_start_q    <= 1'b0;
    end else begin
      clear_counters  <= reg_accept && sel_ctrl && wdata_q[CTRL_CLEAR_COUNTERS_BIT];
      guard_mute_q    <= reg_accept && sel_guard_ctrl && wdata_q[GUARD_MUTE_BIT];
      guard_release_q <= reg_accept && sel_guard_ctrl && wdata_q[GUARD_RELEASE_BIT];
      hist_start_q    <= reg_accept && sel_guard_ctrl && wdata_q[GUARD_HIST_START_BIT];
    end
  end

  assign guard_cfg.clear_counters = clear_counters;
  assign guard_cfg.mute = guard_mute_q;
  assign guard_cfg.release_mute = guard_release_q;
  assign guard_cfg.hist_start = hist_start_q;
  assign guard_cfg.enable = guard_enable_q;
  assign guard_cfg.window_log2 = window_log2_q;
  assign guard_cfg.power_limit = power_limit_q;
  assign guard_cfg.peak_limit = peak_limit_q;
  assign guard_cfg.peak_count = peak_count_q;
  assign guard_cfg.ramp_step = ramp_step_q;
  assign guard_cfg.hist_source = hist_source_q;
  assign guard_cfg.hist_shift = hist_shift_q;
  assign guard_cfg.hist_len = hist_len_q;
  assign guard_cfg.sample_index = sample_count_q;

  // sample counter and stamps
  // A read is decoded a cycle before it completes, so SAMPLE_COUNT reads the next count.
  // The count one pair ahead is kept in a register of its own, so the pair valid, which
  // arrives from the far side of the chip, only selects between two registers. Written as
  // an increment, synthesis would share the adder and run the valid through its carries.
  assign sample_count_next = dpd_cfg.out_valid ? sample_count_ahead_q : sample_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count_q <= '0;
      sample_count_ahead_q <= STAMP_WIDTH'(LANES);
      commit_stamp_q <= '0;
      swap_stamp_q <= '0;
      hist_done_q <= 1'b0;
    end else begin
      sample_count_q <= sample_count_next;
      if (dpd_cfg.out_valid) begin
        sample_count_ahead_q <= sample_count_ahead_q + STAMP_WIDTH'(LANES);
      end
      if (dpd_cfg.commit_done) begin
        commit_stamp_q <= sample_count_q;
      end
      if (dpd_cfg.swap_mark) begin
        swap_stamp_q <= sample_count_q;
      end
      if (guard_cfg.hist_start) begin
        hist_done_q <= 1'b0;
      end else if (guard_cfg.hist_done) begin
        hist_done_q <= 1'b1;
      end
    end
  end

  // table errors hold until the next commit starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_error_q <= '0;
      table_error_status_q <= '0;
    end else begin
      table_error_q <= table_error;
      table_error_status_q <= table_error | (table_error_status_q & {CFR_STAGES{!commit_start_q}});
    end
  end

  // interrupts
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_COMMIT_DONE] = dpd_cfg.commit_done;
    irq_event[IRQ_UNDERFLOW] = |car_cfg.underflow;
    irq_event[IRQ_CFR_CLIP] = cfr1_cfg.clip || cfr2_cfg.clip;
    irq_event[IRQ_DAC_SAT] = |dpd_cfg.saturated;
    irq_event[IRQ_GUARD_TRIP] = guard_cfg.trip;
    irq_event[IRQ_HIST_DONE] = guard_cfg.hist_done;
    irq_event[IRQ_TABLE_ERR] = |(table_error & ~table_error_q);
    irq_event[IRQ_SWAP_DONE] = dpd_cfg.swap_mark;
    irq_event[IRQ_ADAPT_DONE] = adapt_cfg.adapt_done;
    irq_event[IRQ_ADAPT_REJECT] = adapt_cfg.adapt_reject;
  end

  assign irq_clear = (reg_write && sel_irq_status) ? wdata_q[IRQ_COUNT-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = (reg_write && sel_irq_enable) ? wdata_q[IRQ_COUNT-1:0] : irq_enable_q;

  // the line is registered from the next status, so it follows IRQ_STATUS in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q && rst_n;

  // underflow counters
  always_comb begin
    underflow = '0;
    underflow[NUM_CARRIERS-1:0] = car_cfg.underflow;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      underflow_count_q <= '0;
    end else begin
      for (int carrier = 0; carrier < 2; carrier++) begin
        if (clear_counters) begin
          underflow_count_q[carrier] <= COUNT_WIDTH'(underflow[carrier]);
        end else if (underflow[carrier] && underflow_count_q[carrier] != COUNT_MAX) begin
          underflow_count_q[carrier] <= underflow_count_q[carrier] + 1'b1;
        end
      end
    end
  end

  // adaptation registers and windows
  assign dpd_ctrl_accept = reg_accept && sel_dpd_ctrl;

  hmp_regs_adapt #(
      .MEM_DEPTH  (MEM_DEPTH),
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_adapt (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(addr_q),
      .reg_offset(reg_offset),
      .pwrite(write_q),
      .pwdata(wdata_q),
      .reg_write(reg_write),
      .dpd_ctrl_accept(dpd_ctrl_accept),
      .clear_counters(clear_counters),
      .sample_count(sample_count_q),
      .iter_count(iter_count_q),
      .mu(mu_q),
      .reg_mapped(adapt_mapped),
      .reg_writable(adapt_writable),
      .reg_refused(adapt_refused),
      .read_group(read_group_q),
      .read_word(read_word_q),
      .reg_rdata(adapt_rdata),
      .active(adapt_active),
      .dpd_ctrl_refused(adapt_dpd_refused),
      .guard_unity(guard_cfg.unity),
      .guard_tripped(guard_cfg.tripped || guard_cfg.muted),
      .win_space(adapt_win_space),
      .win_refused(adapt_win_refused),
      .win_go(adapt_win_request),
      .win_ack(adapt_win_ack),
      .win_err(adapt_win_err),
      .win_rdata(adapt_win_rdata),
      .cfg(adapt_cfg),
      .coef_win(coef_win),
      .cap_win(cap_win),
      .gram_win(gram_win)
  );

endmodule
