module hmp_align
  import hmp_pkg::*;
  import hmp_align_farrow_pkg::*;
#(
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,

    hmp_phase_if.phase phase,
    hmp_adapt_cfg_if.align cfg,
    hmp_ram_port_if.master ref_ram,
    hmp_ram_port_if.master obs_ram,
    hmp_mac_if.client mac
);

  localparam int unsigned WORDS = CAPTURE_LEN / 2;
  localparam int unsigned WORD_BITS = $clog2(WORDS);
  localparam int unsigned INDEX_WIDTH = CAP_ADDR_WIDTH + 1;
  localparam int unsigned POSITION_WIDTH = INDEX_WIDTH + 2;
  localparam int unsigned STEP_WIDTH = INDEX_WIDTH + 1;
  localparam int unsigned ENV_WIDTH = 12;
  localparam int unsigned CORR_WIDTH = 35;
  localparam int unsigned LAG_WIDTH = 8;
  localparam int unsigned MU_WIDTH = 15;
  localparam int unsigned TAP_WIDTH = FARROW_COEF_WIDTH;
  localparam int unsigned TAP_PAIRS = FARROW_TAPS / 2;
  localparam int unsigned TAP_CENTRE = 3;
  localparam int unsigned ALIGN_GAIN_FRAC = 12;
  localparam int unsigned SAMPLE_MAX = (1 << (SAMPLE_WIDTH - 1)) - 1;
  localparam int unsigned GAIN_SHIFT = 3;
  localparam int unsigned QUOTIENT_WIDTH = 17;
  localparam int unsigned FILTER_SHIFT = FARROW_COEF_FRAC - 1;

  // search geometry, eight lags a pass with the observation words a window ahead
  localparam int unsigned LAGS_PER_PASS = 2 * MAC_LANES;
  localparam int unsigned LAG_COUNT = 2 * ALIGN_MAX_LAG + 1;
  localparam int unsigned PASSES = (LAG_COUNT + LAGS_PER_PASS - 1) / LAGS_PER_PASS;
  localparam int unsigned WINDOW_WORDS = MAC_LANES + 1;
  localparam int unsigned WINDOW_ENVS = 2 * WINDOW_WORDS;
  localparam int unsigned SEARCH_PAIRS = WORDS - ALIGN_MAX_LAG;
  localparam int unsigned SEARCH_READS = SEARCH_PAIRS + MAC_LANES;
  localparam int unsigned SEARCH_REF_FIRST = ALIGN_MAX_LAG / 2 - MAC_LANES;
  localparam int unsigned FILTER_READS = WORDS + TAP_PAIRS;
  localparam int unsigned FILTER_WINDOW = TAP_PAIRS + 1;
  localparam int unsigned HORNER_UPDATE = MAC_LATENCY + 1;
  localparam int unsigned PIPE_DEPTH = RAM_READ_LATENCY + 1;

  typedef logic signed [LAG_WIDTH-1:0] lag_t;

  localparam lag_t MAX_LAG = lag_t'(ALIGN_MAX_LAG);
  localparam lag_t CENTRE_LAG = lag_t'(TAP_CENTRE);
  localparam lag_t TAIL_LAG = lag_t'(FARROW_TAPS - TAP_CENTRE);

  // micro-steps of the fit and the gain
  localparam int unsigned FIT_WAIT = 4;
  localparam int unsigned FIT_RANGE = 5;
  localparam int unsigned GAIN_RE_WAIT = 3;
  localparam int unsigned GAIN_IM_LOAD = 5;
  localparam int unsigned GAIN_IM_WAIT = 6;
  localparam int unsigned GAIN_END = 7;

  typedef logic signed [POSITION_WIDTH-1:0] position_t;
  typedef logic signed [ACC_WIDTH-1:0] wide_t;
  typedef logic signed [TAP_WIDTH-1:0] tap_t;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_SEARCH,
    STATE_SCAN,
    STATE_FIT,
    STATE_TAPS,
    STATE_FILTER,
    STATE_SUMS,
    STATE_GAIN,
    STATE_APPLY
  } state_e;

  typedef enum logic [2:0] {
    ALU_FIT_NUM,
    ALU_FIT_SUM,
    ALU_FIT_DEN,
    ALU_HORNER,
    ALU_GAIN_DEN,
    ALU_GAIN_RE,
    ALU_GAIN_IM
  } alu_e;

  state_e state;
  logic [STEP_WIDTH-1:0] step;
  logic [$clog2(PASSES)-1:0] pass;
  logic [1:0] order;
  logic acked;

  // envelope measure without a square root, max + 3/8 min
  function automatic logic [SAMPLE_WIDTH-1:0] measure(
      input logic signed [SAMPLE_WIDTH-1:0] i_value, input logic signed [SAMPLE_WIDTH-1:0] q_value);
    logic [SAMPLE_WIDTH-1:0] i_abs;
    logic [SAMPLE_WIDTH-1:0] q_abs;
    logic [SAMPLE_WIDTH-1:0] larger;
    logic [SAMPLE_WIDTH-1:0] smaller;
    i_abs   = i_value[SAMPLE_WIDTH-1] ? -i_value : i_value;
    q_abs   = q_value[SAMPLE_WIDTH-1] ? -q_value : q_value;
    larger  = (i_abs > q_abs) ? i_abs : q_abs;
    smaller = (i_abs > q_abs) ? q_abs : i_abs;
    return larger + (smaller >> 2) + (smaller >> 3);
  endfunction

  function automatic logic signed [SAMPLE_WIDTH-1:0] widen(
      input logic signed [OBS_WIDTH-1:0] field);
    return SAMPLE_WIDTH'(field);
  endfunction

  function automatic logic signed [MAC_WIDTH-1:0] operand(
      input logic signed [SAMPLE_WIDTH-1:0] value);
    return MAC_WIDTH'(value);
  endfunction

  // round half up and saturate symmetrically, on the accumulator width
  function automatic sample_t round_sample(input wide_t value, input int unsigned shift);
    wide_t rounded;
    rounded = (value + (wide_t'(1) <<< (shift - 1))) >>> shift;
    if (rounded > wide_t'(SAMPLE_MAX)) begin
      return sample_t'(SAMPLE_MAX);
    end
    if (rounded < -wide_t'(SAMPLE_MAX)) begin
      return -sample_t'(SAMPLE_MAX);
    end
    return sample_t'(rounded);
  endfunction

  // read requests and their tags
  logic obs_slot;
  logic obs_live;
  position_t obs_word;
  logic ref_slot;
  logic [WORD_BITS-1:0] ref_word;
  logic write_slot;
  logic [WORD_BITS-1:0] obs_target;
  logic [PIPE_DEPTH-1:0] obs_slot_pipe;
  logic [PIPE_DEPTH-1:0] obs_live_pipe;
  logic [PIPE_DEPTH-1:0] ref_slot_pipe;
  logic obs_arrive;
  logic ref_arrive;
  logic [CAP_DATA_WIDTH-1:0] obs_data;

  assign obs_arrive = obs_slot_pipe[PIPE_DEPTH-1];
  assign ref_arrive = ref_slot_pipe[PIPE_DEPTH-1];
  assign obs_data   = obs_live_pipe[PIPE_DEPTH-1] ? obs_ram.rdata : '0;

  // issue tags, index 0 in the issue cycle
  logic [MAC_LATENCY:0] result_pipe;
  logic [MAC_LATENCY:0][1:0] lane_pipe;
  logic [MAC_LATENCY:1] issue_pipe;
  logic result_valid;
  logic [1:0] result_lane;

  assign result_valid = result_pipe[MAC_LATENCY];
  assign result_lane  = lane_pipe[MAC_LATENCY];

  // peak of the correlation
  logic signed [LAG_WIDTH-1:0] scan_lag;
  logic [CORR_WIDTH-1:0] scan_value;
  logic [CORR_WIDTH-1:0] best_value;
  logic [CORR_WIDTH-1:0] left_value;
  logic [CORR_WIDTH-1:0] right_value;
  logic [CORR_WIDTH-1:0] previous_value;
  logic want_right;

  // fit, gain and horner arithmetic
  alu_e alu_op;
  wide_t alu_x;
  wide_t alu_y;
  logic alu_carry;
  wide_t alu_sum;
  wide_t sum;
  logic [ACC_WIDTH-1:0] magnitude;
  logic negative;
  logic denominator_zero;
  logic [2:0] horner_tap;
  tap_t horner_coef;

  // divider
  logic dividend_load;
  logic divisor_load;
  logic [ACC_WIDTH-1:0] divisor_value;
  logic divide_start;
  logic divide_done;
  logic [QUOTIENT_WIDTH-1:0] quotient;
  logic [SAMPLE_WIDTH:0] rounded_quotient;

  // fractional delay and filter geometry
  logic [MU_WIDTH-1:0] mu;
  logic signed [LAG_WIDTH-1:0] base;
  logic descending;
  position_t first_sample;
  logic phase_skip;
  position_t first_word;
  tap_t taps[FARROW_TAPS];

  // filter window and outputs
  logic signed [OBS_WIDTH-1:0] window_i[FILTER_WINDOW];
  logic signed [OBS_WIDTH-1:0] window_q[FILTER_WINDOW];
  logic signed [OBS_WIDTH-1:0] hold_i;
  logic signed [OBS_WIDTH-1:0] hold_q;
  logic hold_valid;
  logic shifted;
  logic [3:0] window_count;
  logic [1:0] window_phase;
  position_t read_word;
  position_t out_sample;
  iq_t filter_sample;
  iq_t apply_sample[2];
  iq_t first_half;
  logic out_valid;
  logic out_first;
  logic out_kept;
  iq_t out_value;
  logic pair_ready;
  logic write_now;
  logic [CAP_DATA_WIDTH-1:0] pair_data;
  logic [WORD_BITS-1:0] pair_word;
  logic pending;
  logic [WORD_BITS-1:0] pending_word;
  logic [WORD_BITS-1:0] apply_word;

  // search window
  logic [ENV_WIDTH-1:0] envelopes[WINDOW_ENVS];
  logic [ENV_WIDTH-1:0] ref_envelopes[2];
  logic ref_ready;
  logic first_issue;

  logic [1:0] tap_pair[MAC_LANES];
  logic [2:0] tap_this[MAC_LANES];
  logic [2:0] tap_next[MAC_LANES];

  logic quiet;
  logic abort_now;

  assign abort_now = phase.abort & ~acked;
  assign quiet = ~(|obs_slot_pipe) & ~(|ref_slot_pipe) & ~(|issue_pipe) & ~mac.enable &
      ~hold_valid & ~shifted & ~ref_ready & ~pending;

  // phase control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      step <= '0;
      pass <= '0;
      order <= '0;
      acked <= 1'b0;
      phase.done <= 1'b0;
      phase.reject <= 1'b0;
      phase.reason <= REJECT_NONE;
      phase.abort_ack <= 1'b0;
    end else begin
      phase.done <= 1'b0;
      phase.reject <= 1'b0;
      phase.reason <= REJECT_NONE;
      phase.abort_ack <= 1'b0;
      if (!phase.abort) begin
        acked <= 1'b0;
      end
      if (abort_now) begin
        state <= STATE_IDLE;
        acked <= 1'b1;
        phase.abort_ack <= 1'b1;
      end else begin
        unique case (state)
          STATE_IDLE: begin
            if (phase.start) begin
              state <= STATE_SEARCH;
              step  <= '0;
              pass  <= '0;
            end
          end
          STATE_SEARCH: begin
            if (step != STEP_WIDTH'(SEARCH_READS)) begin
              step <= step + 1'b1;
            end else if (quiet) begin
              state <= STATE_SCAN;
              step  <= '0;
            end
          end
          STATE_SCAN: begin
            step <= step + 1'b1;
            if (step == STEP_WIDTH'(LAGS_PER_PASS - 1)) begin
              step <= '0;
              if (pass != $bits(pass)'(PASSES - 1)) begin
                state <= STATE_SEARCH;
                pass  <= pass + 1'b1;
              end else if (cfg.align_delay == -MAX_LAG || cfg.align_delay == MAX_LAG) begin
                state <= STATE_IDLE;
                phase.reject <= 1'b1;
                phase.reason <= REJECT_ALIGN_RANGE;
              end else begin
                state <= STATE_FIT;
              end
            end
          end
          STATE_FIT: begin
            if (step < STEP_WIDTH'(FIT_WAIT)) begin
              step <= step + 1'b1;
            end else if (step == STEP_WIDTH'(FIT_WAIT)) begin
              if (divide_done) begin
                step <= step + 1'b1;
              end
            end else begin
              state <= STATE_TAPS;
              step  <= '0;
              order <= 2'd2;
            end
          end
          STATE_TAPS: begin
            step <= step + 1'b1;
            if (step == STEP_WIDTH'(HORNER_UPDATE + FARROW_TAPS - 1)) begin
              step  <= '0;
              order <= order - 1'b1;
              if (order == 2'd0) begin
                state <= STATE_FILTER;
              end
            end
          end
          STATE_FILTER: begin
            if (step != STEP_WIDTH'(2 * FILTER_READS)) begin
              step <= step + 1'b1;
            end else if (quiet) begin
              state <= STATE_SUMS;
              step  <= '0;
            end
          end
          STATE_SUMS: begin
            if (step != STEP_WIDTH'(WORDS)) begin
              step <= step + 1'b1;
            end else if (quiet) begin
              state <= STATE_GAIN;
              step  <= '0;
            end
          end
          STATE_GAIN: begin
            if (step == STEP_WIDTH'(GAIN_RE_WAIT) || step == STEP_WIDTH'(GAIN_IM_WAIT)) begin
              if (divide_done) begin
                step <= step + 1'b1;
              end
            end else if (step == STEP_WIDTH'(GAIN_END)) begin
              state <= STATE_APPLY;
              step  <= '0;
            end else begin
              step <= step + 1'b1;
            end
          end
          STATE_APPLY: begin
            if (step != STEP_WIDTH'(2 * WORDS)) begin
              step <= step + 1'b1;
            end else if (quiet) begin
              state <= STATE_IDLE;
              phase.done <= 1'b1;
            end
          end
          default: begin
            state <= STATE_IDLE;
          end
        endcase
      end
    end
  end

  assign phase.swapped = 1'b0;

  // ram requests
  always_comb begin
    obs_slot   = 1'b0;
    obs_live   = 1'b0;
    obs_word   = '0;
    ref_slot   = 1'b0;
    ref_word   = '0;
    write_slot = 1'b0;
    unique case (state)
      STATE_SEARCH: begin
        if (step < STEP_WIDTH'(SEARCH_READS)) begin
          obs_slot = 1'b1;
          obs_word = position_t'(MAC_LANES * pass) + position_t'(step);
          obs_live = obs_word < position_t'(WORDS);
          ref_slot = step >= STEP_WIDTH'(MAC_LANES);
          ref_word = WORD_BITS'(SEARCH_REF_FIRST + step);
        end
      end
      STATE_FILTER: begin
        if (!step[0] && step < STEP_WIDTH'(2 * FILTER_READS)) begin
          obs_slot = 1'b1;
          obs_word = read_word;
          obs_live = read_word >= 0 && read_word < position_t'(WORDS);
        end
        write_slot = (pair_ready || pending) && !obs_slot;
      end
      STATE_SUMS: begin
        if (step < STEP_WIDTH'(WORDS)) begin
          obs_slot = 1'b1;
          obs_live = 1'b1;
          obs_word = position_t'(step);
          ref_slot = 1'b1;
          ref_word = WORD_BITS'(step);
        end
      end
      STATE_APPLY: begin
        if (!step[0] && step < STEP_WIDTH'(2 * WORDS)) begin
          obs_slot = 1'b1;
          obs_live = 1'b1;
          obs_word = position_t'(step[STEP_WIDTH-1:1]);
        end
        write_slot = (pair_ready || pending) && !obs_slot;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_now) begin
      obs_ram.enable <= 1'b0;
      obs_ram.write  <= 1'b0;
      obs_ram.addr   <= '0;
      ref_ram.enable <= 1'b0;
      ref_ram.addr   <= '0;
      obs_slot_pipe  <= '0;
      obs_live_pipe  <= '0;
      ref_slot_pipe  <= '0;
    end else begin
      obs_ram.enable <= (obs_slot & obs_live) | write_slot;
      obs_ram.write  <= write_slot;
      obs_ram.addr   <= CAP_ADDR_WIDTH'(obs_target);
      ref_ram.enable <= ref_slot;
      ref_ram.addr   <= CAP_ADDR_WIDTH'(ref_word);
      obs_slot_pipe  <= {obs_slot_pipe[PIPE_DEPTH-2:0], obs_slot};
      obs_live_pipe  <= {obs_live_pipe[PIPE_DEPTH-2:0], obs_slot & obs_live};
      ref_slot_pipe  <= {ref_slot_pipe[PIPE_DEPTH-2:0], ref_slot};
    end
  end

  assign ref_ram.write = 1'b0;
  assign ref_ram.wdata = '0;

  // search window; the observation has 14-bit samples, so its measure keeps two more low bits
  logic [SAMPLE_WIDTH-1:0] obs_measure[2];
  logic [SAMPLE_WIDTH-1:0] ref_measure[2];
  logic signed [OBS_WIDTH-1:0] obs_i[2];
  logic signed [OBS_WIDTH-1:0] obs_q[2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      obs_i[k] = obs_data[IQ_WIDTH*k+:OBS_WIDTH];
      obs_q[k] = obs_data[IQ_WIDTH*k+SAMPLE_WIDTH+:OBS_WIDTH];
      obs_measure[k] = measure(widen(obs_i[k]), widen(obs_q[k]));
      ref_measure[k] = measure(
        ref_ram.rdata[IQ_WIDTH*k+:SAMPLE_WIDTH],
        ref_ram.rdata[IQ_WIDTH*k+SAMPLE_WIDTH+:SAMPLE_WIDTH]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_SEARCH && obs_arrive) begin
      for (int k = 0; k < WINDOW_ENVS - 2; k++) begin
        envelopes[k] <= envelopes[k+2];
      end
      for (int k = 0; k < 2; k++) begin
        envelopes[WINDOW_ENVS-2+k] <= obs_measure[k][ENV_WIDTH+1:2];
      end
    end
    if (ref_arrive) begin
      for (int k = 0; k < 2; k++) begin
        ref_envelopes[k] <= ref_measure[k][ENV_WIDTH+3:4];
      end
    end
  end

  logic unused_measure;
  assign unused_measure = ^{obs_measure[0][SAMPLE_WIDTH-1:ENV_WIDTH+2], obs_measure[0][1:0],
                            obs_measure[1][SAMPLE_WIDTH-1:ENV_WIDTH+2], obs_measure[1][1:0],
                            ref_measure[0][3:0], ref_measure[1][3:0]};

  always_ff @(posedge clk) begin
    if (!rst_n || abort_now) begin
      ref_ready <= 1'b0;
    end else begin
      ref_ready <= ref_arrive && state == STATE_SEARCH;
    end
  end

  // filter window, one element per cycle from alternate reads
  always_ff @(posedge clk) begin
    if (!rst_n || abort_now) begin
      hold_valid <= 1'b0;
      shifted <= 1'b0;
      window_count <= '0;
      window_phase <= '0;
    end else begin
      shifted <= 1'b0;
      if (state == STATE_TAPS) begin
        hold_valid   <= 1'b0;
        window_count <= '0;
        window_phase <= 2'd3;
      end else if (state == STATE_FILTER && (obs_arrive || hold_valid)) begin
        hold_valid <= obs_arrive;
        shifted <= 1'b1;
        window_phase <= window_phase + 1'b1;
        if (window_count != 4'd8) begin
          window_count <= window_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_FILTER && (obs_arrive || hold_valid)) begin
      for (int k = 0; k < FILTER_WINDOW - 1; k++) begin
        window_i[k] <= window_i[k+1];
        window_q[k] <= window_q[k+1];
      end
      if (obs_arrive) begin
        window_i[FILTER_WINDOW-1] <= descending ? obs_i[1] : obs_i[0];
        window_q[FILTER_WINDOW-1] <= descending ? obs_q[1] : obs_q[0];
        hold_i <= descending ? obs_i[0] : obs_i[1];
        hold_q <= descending ? obs_q[0] : obs_q[1];
      end else begin
        window_i[FILTER_WINDOW-1] <= hold_i;
        window_q[FILTER_WINDOW-1] <= hold_q;
      end
    end
  end

  // lane l works on tap pair (phase - l) of its own output
  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      tap_pair[lane] = window_phase - 2'(lane);
      tap_this[lane] = 3'(tap_pair[lane]);
      tap_next[lane] = tap_this[lane] + 3'd1;
    end
  end

  // array operations
  always_ff @(posedge clk) begin
    if (!rst_n || abort_now) begin
      mac.enable <= 1'b0;
      mac.op <= MAC_MUL;
      mac.clear <= '0;
      first_issue <= 1'b0;
      result_pipe <= '0;
      lane_pipe <= '0;
      issue_pipe <= '0;
    end else begin
      mac.enable  <= 1'b0;
      result_pipe <= {result_pipe[MAC_LATENCY-1:0], 1'b0};
      lane_pipe   <= {lane_pipe[MAC_LATENCY-1:0], 2'd0};
      issue_pipe  <= {issue_pipe[MAC_LATENCY-1:1], mac.enable};
      if ((state == STATE_SEARCH || state == STATE_SUMS) && step == '0) begin
        first_issue <= 1'b1;
      end
      unique case (state)
        STATE_SEARCH: begin
          if (ref_ready) begin
            mac.enable  <= 1'b1;
            mac.op      <= MAC_CORR;
            mac.clear   <= {MAC_LANES{first_issue}};
            first_issue <= 1'b0;
          end
        end
        STATE_TAPS: begin
          if (step == '0) begin
            mac.enable <= 1'b1;
            mac.op     <= MAC_MUL;
            mac.clear  <= '1;
          end
        end
        STATE_FILTER: begin
          if (shifted && window_count >= 4'd5) begin
            mac.enable <= 1'b1;
            mac.op <= MAC_CORR;
            for (int lane = 0; lane < MAC_LANES; lane++) begin
              mac.clear[lane] <= window_phase == 2'(lane);
            end
            result_pipe[0] <= window_count == 4'd8;
            lane_pipe[0]   <= window_phase + 1'b1;
          end
        end
        STATE_SUMS: begin
          if (obs_arrive) begin
            mac.enable  <= 1'b1;
            mac.op      <= MAC_MUL_CONJ;
            mac.clear   <= {MAC_LANES{first_issue}};
            first_issue <= 1'b0;
          end
        end
        STATE_APPLY: begin
          if (obs_arrive) begin
            mac.enable <= 1'b1;
            mac.op <= MAC_MUL;
            mac.clear <= '1;
            result_pipe[0] <= 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      unique case (state)
        STATE_SEARCH: begin
          mac.a_re[lane] <= MAC_WIDTH'(ref_envelopes[0]);
          mac.a_im[lane] <= MAC_WIDTH'(ref_envelopes[1]);
          mac.b_re[lane] <= MAC_WIDTH'(envelopes[2*lane]);
          mac.b_im[lane] <= MAC_WIDTH'(envelopes[2*lane+1]);
          mac.c_re[lane] <= MAC_WIDTH'(envelopes[2*lane+1]);
          mac.c_im[lane] <= MAC_WIDTH'(envelopes[2*lane+2]);
        end
        STATE_TAPS: begin
          mac.a_re[lane] <= MAC_WIDTH'(taps[lane]);
          mac.a_im[lane] <= MAC_WIDTH'(taps[lane+MAC_LANES]);
          mac.b_re[lane] <= MAC_WIDTH'(mu);
          mac.b_im[lane] <= '0;
          mac.c_re[lane] <= '0;
          mac.c_im[lane] <= '0;
        end
        STATE_FILTER: begin
          mac.a_re[lane] <= MAC_WIDTH'(taps[{tap_pair[lane], 1'b0}]);
          mac.a_im[lane] <= MAC_WIDTH'(taps[{tap_pair[lane], 1'b1}]);
          mac.b_re[lane] <= MAC_WIDTH'(window_i[tap_this[lane]]);
          mac.b_im[lane] <= MAC_WIDTH'(window_i[tap_next[lane]]);
          mac.c_re[lane] <= MAC_WIDTH'(window_q[tap_this[lane]]);
          mac.c_im[lane] <= MAC_WIDTH'(window_q[tap_next[lane]]);
        end
        STATE_SUMS: begin
          mac.a_re[lane] <= operand(
              lane < 2 ? ref_ram.rdata[IQ_WIDTH*(lane%2)+:SAMPLE_WIDTH] :
                                    obs_ram.rdata[IQ_WIDTH*(lane%2)+:SAMPLE_WIDTH]
          );
          mac.a_im[lane] <= operand(
              lane < 2 ? ref_ram.rdata[IQ_WIDTH*(lane%2)+SAMPLE_WIDTH+:SAMPLE_WIDTH] :
                                    obs_ram.rdata[IQ_WIDTH*(lane%2)+SAMPLE_WIDTH+:SAMPLE_WIDTH]
          );
          mac.b_re[lane] <= operand(obs_ram.rdata[IQ_WIDTH*(lane%2)+:SAMPLE_WIDTH]);
          mac.b_im[lane] <= operand(obs_ram.rdata[IQ_WIDTH*(lane%2)+SAMPLE_WIDTH+:SAMPLE_WIDTH]);
          mac.c_re[lane] <= '0;
          mac.c_im[lane] <= '0;
        end
        // operands matter only with the enable, so the other states take these instead of holding
        default: begin
          mac.a_re[lane] <= operand(obs_ram.rdata[IQ_WIDTH*(lane%2)+:SAMPLE_WIDTH]);
          mac.a_im[lane] <= operand(obs_ram.rdata[IQ_WIDTH*(lane%2)+SAMPLE_WIDTH+:SAMPLE_WIDTH]);
          mac.b_re[lane] <= operand(cfg.align_gain[0+:SAMPLE_WIDTH]);
          mac.b_im[lane] <= operand(cfg.align_gain[SAMPLE_WIDTH+:SAMPLE_WIDTH]);
          mac.c_re[lane] <= '0;
          mac.c_im[lane] <= '0;
        end
      endcase
    end
  end

  // correlation scan, lags in increasing order, the first maximum wins
  assign scan_lag = LAG_WIDTH'(LAGS_PER_PASS * pass) - LAG_WIDTH'(ALIGN_MAX_LAG) + LAG_WIDTH'(step);
  assign scan_value = step[0] ? mac.acc_im[step[2:1]][CORR_WIDTH-1:0] :
      mac.acc_re[step[2:1]][CORR_WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.align_delay <= '0;
      want_right <= 1'b0;
    end else if (state == STATE_SCAN && scan_lag <= MAX_LAG) begin
      if (scan_lag == -MAX_LAG || scan_value > best_value) begin
        cfg.align_delay <= scan_lag;
        want_right <= 1'b1;
      end else begin
        want_right <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_SCAN && scan_lag <= MAX_LAG) begin
      previous_value <= scan_value;
      if (scan_lag == -MAX_LAG || scan_value > best_value) begin
        best_value <= scan_value;
        left_value <= previous_value;
      end else if (want_right) begin
        right_value <= scan_value;
      end
    end
  end

  // shared adder of the fit, the gain and the horner steps
  always_comb begin
    alu_op = ALU_FIT_NUM;
    horner_tap = 3'(step - STEP_WIDTH'(HORNER_UPDATE));
    unique case (state)
      STATE_FIT:
      alu_op = step == '0 ? ALU_FIT_NUM : (step == STEP_WIDTH'(1) ? ALU_FIT_SUM : ALU_FIT_DEN);
      STATE_TAPS: alu_op = ALU_HORNER;
      STATE_GAIN:
      alu_op = step == '0 ? ALU_GAIN_DEN : (step == STEP_WIDTH'(1) ? ALU_GAIN_RE : ALU_GAIN_IM);
      default: alu_op = ALU_FIT_NUM;
    endcase
    horner_coef = FARROW_COEF[horner_tap][order];
    alu_carry   = 1'b0;
    unique case (alu_op)
      ALU_FIT_NUM: begin
        alu_x = wide_t'(right_value);
        alu_y = ~wide_t'(left_value);
        alu_carry = 1'b1;
      end
      ALU_FIT_SUM: begin
        alu_x = wide_t'(left_value);
        alu_y = wide_t'(right_value);
      end
      ALU_FIT_DEN: begin
        alu_x = wide_t'({best_value, 1'b0});
        alu_y = ~sum;
        alu_carry = 1'b1;
      end
      ALU_HORNER: begin
        alu_x = horner_tap[2] ? mac.acc_im[horner_tap[1:0]] : mac.acc_re[horner_tap[1:0]];
        alu_y = (wide_t'(horner_coef) <<< MU_WIDTH) | (wide_t'(1) <<< (MU_WIDTH - 1));
      end
      ALU_GAIN_DEN: begin
        alu_x = mac.acc_re[2];
        alu_y = mac.acc_re[3];
      end
      ALU_GAIN_RE: begin
        alu_x = mac.acc_re[0];
        alu_y = mac.acc_re[1];
      end
      default: begin
        alu_x = mac.acc_im[0];
        alu_y = mac.acc_im[1];
      end
    endcase
    alu_sum = alu_x + alu_y + wide_t'(alu_carry);
  end

  assign magnitude = sum[ACC_WIDTH-1] ? ACC_WIDTH'(-sum) : ACC_WIDTH'(sum);

  always_ff @(posedge clk) begin
    sum <= alu_sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      negative <= 1'b0;
      denominator_zero <= 1'b0;
    end else begin
      if (dividend_load) begin
        negative <= sum[ACC_WIDTH-1];
      end
      if (state == STATE_GAIN && step == STEP_WIDTH'(1)) begin
        denominator_zero <= sum == '0;
      end
    end
  end

  // divider loads by step
  always_comb begin
    dividend_load = 1'b0;
    divisor_load  = 1'b0;
    divide_start  = 1'b0;
    divisor_value = ACC_WIDTH'(sum <<< 1);
    if (state == STATE_FIT) begin
      dividend_load = step == STEP_WIDTH'(1);
      divisor_load  = step == STEP_WIDTH'(FIT_WAIT - 1);
      divide_start  = step == STEP_WIDTH'(FIT_WAIT - 1);
    end else if (state == STATE_GAIN) begin
      divisor_value = ACC_WIDTH'(sum <<< GAIN_SHIFT);
      divisor_load  = step == STEP_WIDTH'(1);
      dividend_load = step == STEP_WIDTH'(GAIN_RE_WAIT - 1) || step == STEP_WIDTH'(GAIN_IM_LOAD);
      divide_start  = dividend_load;
    end
  end

  hmp_align_divider #(
      .WIDTH(ACC_WIDTH),
      .QUOTIENT_WIDTH(QUOTIENT_WIDTH)
  ) u_divider (
      .clk(clk),
      .rst_n(rst_n),
      .dividend_load(dividend_load),
      .dividend(magnitude),
      .divisor_load(divisor_load),
      .divisor(divisor_value),
      .start(divide_start),
      .done(divide_done),
      .quotient(quotient)
  );

  assign rounded_quotient = (SAMPLE_WIDTH + 1)'(quotient[SAMPLE_WIDTH-1:0]) + 1'b1;

  logic unused_round_bit;
  assign unused_round_bit = rounded_quotient[0];

  // results
  logic [SAMPLE_WIDTH-1:0] fraction;
  logic [SAMPLE_WIDTH-1:0] gain_magnitude;
  logic [SAMPLE_WIDTH-1:0] gain;
  logic fraction_negative;

  assign fraction = SAMPLE_WIDTH'(rounded_quotient[SAMPLE_WIDTH:1]);
  assign fraction_negative = negative && fraction != '0;
  assign gain_magnitude = (quotient[QUOTIENT_WIDTH-1] || fraction[SAMPLE_WIDTH-1]) ?
      SAMPLE_WIDTH'(SAMPLE_MAX) : fraction;
  assign gain = denominator_zero ? '0 : (negative ? -gain_magnitude : gain_magnitude);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.align_frac <= '0;
      cfg.align_gain <= '0;
      cfg.n_first <= '0;
      cfg.n_last <= '0;
      mu <= '0;
      base <= '0;
    end else begin
      if (state == STATE_FIT && divide_done) begin
        cfg.align_frac <= fraction_negative ? -fraction : fraction;
        mu <= fraction_negative ? MU_WIDTH'(-fraction) : MU_WIDTH'(fraction);
        base <= cfg.align_delay - LAG_WIDTH'(fraction_negative);
      end
      if (state == STATE_FIT && step == STEP_WIDTH'(FIT_RANGE)) begin
        cfg.n_first <= base < CENTRE_LAG ? INDEX_WIDTH'(CENTRE_LAG - base) : '0;
        cfg.n_last <= base > -TAIL_LAG ?
            INDEX_WIDTH'(position_t'(CAPTURE_LEN - FARROW_TAPS + TAP_CENTRE) - position_t'(base)) :
            INDEX_WIDTH'(CAPTURE_LEN - 1);
      end
      if (state == STATE_GAIN && divide_done) begin
        if (step == STEP_WIDTH'(GAIN_RE_WAIT)) begin
          cfg.align_gain[0+:SAMPLE_WIDTH] <= gain;
        end else begin
          cfg.align_gain[SAMPLE_WIDTH+:SAMPLE_WIDTH] <= gain;
        end
      end
    end
  end

  // horner steps, one tap a cycle; the last step stores the taps reversed for a descending pass
  always_ff @(posedge clk) begin
    if (state == STATE_FIT) begin
      for (int k = 0; k < FARROW_TAPS; k++) begin
        taps[k] <= FARROW_COEF[k][FARROW_ORDER-1];
      end
    end else if (state == STATE_TAPS && step >= STEP_WIDTH'(HORNER_UPDATE)) begin
      taps[(order == 2'd0 && descending) ? 3'(FARROW_TAPS - 1) - horner_tap : horner_tap] <=
          alu_sum[MU_WIDTH+:TAP_WIDTH];
    end
  end

  // filter geometry, ascending for a non-negative base so reads stay ahead of writes
  assign descending = base[LAG_WIDTH-1];
  assign first_sample = descending ?
      position_t'(CAPTURE_LEN - 1 + FARROW_TAPS - TAP_CENTRE - 1) + position_t'(base) :
      position_t'(base) - position_t'(TAP_CENTRE);
  assign phase_skip = descending ? ~first_sample[0] : first_sample[0];
  assign first_word = first_sample >>> 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_word <= '0;
    end else if (state == STATE_TAPS) begin
      read_word <= first_word;
    end else if (state == STATE_FILTER && obs_slot) begin
      read_word <= descending ? read_word - 1'b1 : read_word + 1'b1;
    end
  end

  // filter and apply outputs in pairs, written at once or, after a read request, in the next cycle
  assign filter_sample.i = round_sample(mac.acc_re[result_lane], FILTER_SHIFT);
  assign filter_sample.q = round_sample(mac.acc_im[result_lane], FILTER_SHIFT);
  assign apply_sample[0].i = round_sample(mac.acc_re[0], ALIGN_GAIN_FRAC);
  assign apply_sample[0].q = round_sample(mac.acc_im[0], ALIGN_GAIN_FRAC);
  assign apply_sample[1].i = round_sample(mac.acc_re[1], ALIGN_GAIN_FRAC);
  assign apply_sample[1].q = round_sample(mac.acc_im[1], ALIGN_GAIN_FRAC);
  assign out_valid = out_sample >= 0 && out_sample < position_t'(CAPTURE_LEN);
  assign out_first = out_sample[0] == descending;
  assign out_kept = out_sample >= position_t'(cfg.n_first) && out_sample <= position_t'(cfg.n_last);
  assign out_value = out_kept ? filter_sample : '0;

  assign pair_ready = result_valid &&
      ((state == STATE_FILTER && out_valid && !out_first) || state == STATE_APPLY);
  assign write_now = pair_ready && !obs_slot;

  always_comb begin
    if (write_now) begin
      obs_target = pair_word;
    end else if (write_slot) begin
      obs_target = pending_word;
    end else begin
      obs_target = WORD_BITS'(obs_word);
    end
  end

  always_comb begin
    if (state == STATE_APPLY) begin
      pair_data = {apply_sample[1], apply_sample[0]};
      pair_word = apply_word;
    end else begin
      pair_data = descending ? {first_half, out_value} : {out_value, first_half};
      pair_word = WORD_BITS'(out_sample >>> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort_now) begin
      pending <= 1'b0;
    end else if (pair_ready) begin
      pending <= !write_now;
    end else if (write_slot) begin
      pending <= 1'b0;
    end
  end

  // a waiting pair stays in the port's data register, because no pair forms in the next cycle
  always_ff @(posedge clk) begin
    if (pair_ready) begin
      obs_ram.wdata <= pair_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_word <= '0;
      out_sample   <= '0;
      apply_word   <= '0;
    end else begin
      if (pair_ready) begin
        pending_word <= pair_word;
      end
      if (state == STATE_GAIN) begin
        apply_word <= '0;
      end else if (state == STATE_APPLY && result_valid) begin
        apply_word <= apply_word + 1'b1;
      end
      if (state == STATE_TAPS) begin
        out_sample <= descending ? position_t'(CAPTURE_LEN - 1) + position_t'(phase_skip) :
            -position_t'(phase_skip);
      end else if (state == STATE_FILTER && result_valid) begin
        out_sample <= descending ? out_sample - 1'b1 : out_sample + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_FILTER && result_valid && out_valid && out_first) begin
      first_half <= out_value;
    end
  end

endmodule
