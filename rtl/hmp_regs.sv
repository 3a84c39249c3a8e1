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

  localparam int unsigned CAPTURE_LOG2 = log2_ceil(CAPTURE_LEN);
  localparam int unsigned DATA_WIDTH = APB_DATA_WIDTH;
  localparam int unsigned READ_GROUPS = 8;
  localparam int unsigned READ_WORDS = 16;
  localparam int unsigned DPD_SETTINGS_LSB = 8;
  localparam int unsigned DPD_SETTINGS_WIDTH = 24;

  // reset leaves: the APB front end with the settings, the commit with the status, and
  // the adaptation registers
  localparam int unsigned LEAF_APB = 0;
  localparam int unsigned LEAF_STATUS = 1;
  localparam int unsigned LEAF_ADAPT = 2;
  localparam int unsigned RESET_LEAVES = 3;

  localparam logic [DATA_WIDTH-1:0] PARAMS_VALUE = {
    3'd0, 5'(CAPTURE_LOG2), 4'd0, 4'(NUM_CPG), 8'(LUT_ENTRIES), 4'(MEM_DEPTH), 4'(NUM_CARRIERS)
  };

  logic [RESET_LEAVES-1:0] leaf_rst_n;
  logic apb_rst_n;
  logic status_rst_n;
  logic adapt_rst_n;

  // registered request
  logic [APB_ADDR_WIDTH-1:0] addr_q;
  logic write_q;
  logic [DATA_WIDTH-1:0] wdata_q;
  logic [READ_GROUPS-1:0] read_group_q;
  logic [READ_WORDS-1:0] read_word_q;
  logic bin_space;
  logic [APB_ADDR_WIDTH-1:0] reg_offset;
  logic reg_accept;
  logic reg_write;
  logic swap_request;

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

  // refusals
  logic commit_busy;
  logic ctrl_refused;
  logic dpd_ctrl_refused;
  logic guard_ctrl_refused;
  logic reg_refused;

  // commit and committed shadows
  logic commit_armed;
  logic commit_in_flight;
  logic commit_start_q;
  logic [1:0] car_enable_q;
  logic [1:0][PHASE_WIDTH-1:0] car_freq_q;
  logic [1:0][SAMPLE_WIDTH-1:0] car_gain_q;
  logic [CFR_STAGES-1:0] cfr_enable_q;
  logic [CFR_STAGES-1:0][THRESH_WIDTH-1:0] cfr_thresh_q;
  logic [SAMPLE_WIDTH-1:0] gain_out_q;

  // predistorter and guard settings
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
  logic guard_mute_q;
  logic guard_release_q;
  logic hist_start_q;

  // status, interrupts and counters
  logic [CFR_STAGES-1:0] table_error;
  logic [CFR_STAGES-1:0] table_error_q;
  logic [CFR_STAGES-1:0] table_error_status_q;
  logic [CFR_STAGES-1:0] table_valid;
  logic [IRQ_COUNT-1:0] irq_event;
  logic [IRQ_COUNT-1:0] irq_status_q;
  logic [IRQ_COUNT-1:0] irq_enable_q;
  logic clear_counters;
  logic hist_done_q;
  logic [1:0] underflow;
  logic [1:0][COUNT_WIDTH-1:0] underflow_count_q;
  logic [STAMP_WIDTH-1:0] sample_count_q;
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

  hmp_reset_leaves #(
      .LEAVES(RESET_LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign apb_rst_n = leaf_rst_n[LEAF_APB];
  assign status_rst_n = leaf_rst_n[LEAF_STATUS];
  assign adapt_rst_n = leaf_rst_n[LEAF_ADAPT];

  // apb front end
  hmp_regs_apb #(
      .MEM_DEPTH  (MEM_DEPTH),
      .LUT_ENTRIES(LUT_ENTRIES)
  ) u_apb (
      .clk(clk),
      .rst_n(apb_rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .addr_q(addr_q),
      .write_q(write_q),
      .wdata_q(wdata_q),
      .read_group_q(read_group_q),
      .read_word_q(read_word_q),
      .bin_space(bin_space),
      .reg_offset(reg_offset),
      .reg_accept(reg_accept),
      .reg_write(reg_write),
      .reg_refused(reg_refused),
      .reg_rdata(reg_rdata),
      .swap_write(sel_dpd_ctrl && write_q && wdata_q[DPD_LUT_SWAP_BIT]),
      .commit_busy(commit_busy),
      .adapt_active(adapt_active),
      .lut_win(lut_win),
      .pulse1_win(pulse1_win),
      .pulse2_win(pulse2_win),
      .swap_request(swap_request),
      .swap_ack(dpd_cfg.swap_ack),
      .adapt_win_space(adapt_win_space),
      .adapt_win_refused(adapt_win_refused),
      .adapt_win_request(adapt_win_request),
      .adapt_win_ack(adapt_win_ack),
      .adapt_win_err(adapt_win_err),
      .adapt_win_rdata(adapt_win_rdata)
  );

  assign dpd_cfg.swap_req = swap_request;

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
    commit_in_flight,
    commit_armed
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
  assign commit_busy = commit_armed || commit_in_flight;
  assign ctrl_refused = sel_ctrl && wdata_q[CTRL_COMMIT_BIT] && commit_busy;
  assign dpd_ctrl_refused = sel_dpd_ctrl && (adapt_dpd_refused
      || (wdata_q[DPD_ENABLE_BIT] && !dpd_cfg.active_valid)
      || (wdata_q[DPD_LUT_SWAP_BIT] && dpd_cfg.stale));
  assign guard_ctrl_refused = sel_guard_ctrl && wdata_q[GUARD_MUTE_BIT] && wdata_q[GUARD_RELEASE_BIT];
  assign reg_refused = !reg_mapped || (write_q && (!reg_writable || (reg_committed && commit_busy)
      || ctrl_refused || dpd_ctrl_refused || guard_ctrl_refused || adapt_refused));

  // commit sequence and committed shadows
  hmp_regs_commit #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_commit (
      .clk(clk),
      .rst_n(status_rst_n),
      .frame_strobe(frame_strobe),
      .reg_write(reg_write),
      .wdata(wdata_q),
      .sel_ctrl(sel_ctrl),
      .sel_car_enable(sel_car_enable),
      .sel_car0_freq(sel_car0_freq),
      .sel_car1_freq(sel_car1_freq),
      .sel_car0_gain(sel_car0_gain),
      .sel_car1_gain(sel_car1_gain),
      .sel_cfr_ctrl(sel_cfr_ctrl),
      .sel_cfr1_thresh(sel_cfr1_thresh),
      .sel_cfr2_thresh(sel_cfr2_thresh),
      .sel_dpd_gout(sel_dpd_gout),
      .commit_done(dpd_cfg.commit_done),
      .commit_armed(commit_armed),
      .commit_in_flight(commit_in_flight),
      .commit_start_q(commit_start_q),
      .car_enable_q(car_enable_q),
      .car_freq_q(car_freq_q),
      .car_gain_q(car_gain_q),
      .cfr_enable_q(cfr_enable_q),
      .cfr_thresh_q(cfr_thresh_q),
      .gain_out_q(gain_out_q)
  );

  assign car_cfg.commit_start = commit_start_q;
  assign car_cfg.enable = car_enable_q[NUM_CARRIERS-1:0];
  assign car_cfg.freq = car_freq_q[NUM_CARRIERS-1:0];
  assign car_cfg.gain = car_gain_q[NUM_CARRIERS-1:0];
  assign cfr1_cfg.enable = cfr_enable_q[0];
  assign cfr1_cfg.thresh = cfr_thresh_q[0];
  assign cfr2_cfg.enable = cfr_enable_q[1];
  assign cfr2_cfg.thresh = cfr_thresh_q[1];
  assign dpd_cfg.gain_out = gain_out_q;

  // predistorter controls
  always_ff @(posedge clk) begin
    if (!apb_rst_n) begin
      dpd_enable_q <= 1'b0;
    end else if (reg_write && sel_dpd_ctrl) begin
      dpd_enable_q <= wdata_q[DPD_ENABLE_BIT];
    end
  end

  hmp_regs_field #(
      .WIDTH(DPD_SETTINGS_WIDTH)
  ) u_dpd_settings (
      .clk  (clk),
      .rst_n(apb_rst_n),
      .write(reg_write && sel_dpd_ctrl && !adapt_active),
      .data (wdata_q[DPD_SETTINGS_LSB+:DPD_SETTINGS_WIDTH]),
      .value({mu_q, iter_count_q})
  );

  assign dpd_cfg.enable = dpd_enable_q;

  // guard and histogram settings
  hmp_regs_guard u_guard (
      .clk(clk),
      .rst_n(apb_rst_n),
      .reg_write(reg_write),
      .reg_accept(reg_accept),
      .wdata(wdata_q),
      .sel_guard_ctrl(sel_guard_ctrl),
      .sel_power_limit(sel_power_limit),
      .sel_peak_limit(sel_peak_limit),
      .sel_peak_count(sel_peak_count),
      .sel_ramp_step(sel_ramp_step),
      .sel_hist_ctrl(sel_hist_ctrl),
      .sel_hist_len(sel_hist_len),
      .guard_enable_q(guard_enable_q),
      .window_log2_q(window_log2_q),
      .power_limit_q(power_limit_q),
      .peak_limit_q(peak_limit_q),
      .peak_count_q(peak_count_q),
      .ramp_step_q(ramp_step_q),
      .hist_shift_q(hist_shift_q),
      .hist_source_q(hist_source_q),
      .hist_len_q(hist_len_q),
      .guard_mute_q(guard_mute_q),
      .guard_release_q(guard_release_q),
      .hist_start_q(hist_start_q)
  );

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

  // table errors hold until the next commit starts
  always_ff @(posedge clk) begin
    if (!apb_rst_n) begin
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

  // underflow counters
  always_comb begin
    underflow = '0;
    underflow[NUM_CARRIERS-1:0] = car_cfg.underflow;
  end

  // counters, stamps and interrupt status
  hmp_regs_status u_status (
      .clk(clk),
      .rst_n(status_rst_n),
      .reg_write(reg_write),
      .reg_accept(reg_accept),
      .wdata(wdata_q),
      .sel_ctrl(sel_ctrl),
      .sel_irq_status(sel_irq_status),
      .sel_irq_enable(sel_irq_enable),
      .out_valid(dpd_cfg.out_valid),
      .commit_done(dpd_cfg.commit_done),
      .swap_mark(dpd_cfg.swap_mark),
      .hist_start(guard_cfg.hist_start),
      .hist_done(guard_cfg.hist_done),
      .underflow(underflow),
      .irq_event(irq_event),
      .clear_counters(clear_counters),
      .sample_count_q(sample_count_q),
      .sample_count_next(sample_count_next),
      .commit_stamp_q(commit_stamp_q),
      .swap_stamp_q(swap_stamp_q),
      .hist_done_q(hist_done_q),
      .underflow_count_q(underflow_count_q),
      .irq_status_q(irq_status_q),
      .irq_enable_q(irq_enable_q),
      .irq(irq)
  );

  // adaptation registers and windows
  assign dpd_ctrl_accept = reg_accept && sel_dpd_ctrl;

  hmp_regs_adapt #(
      .MEM_DEPTH  (MEM_DEPTH),
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_adapt (
      .clk(clk),
      .rst_n(adapt_rst_n),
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
