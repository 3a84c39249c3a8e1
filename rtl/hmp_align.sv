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
  localparam int unsigned FILTER_SHIFT = FARROW_COEF_FRAC - 1;
  localparam int unsigned ROUND_WIDTH = SAMPLE_WIDTH + 2;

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
  localparam int unsigned HORNER_UPDATE = MAC_LATENCY + 1;
  localparam int unsigned LEAF_CONTROL = 0;
  localparam int unsigned LEAF_SEARCH = 1;
  localparam int unsigned LEAF_FIT = 2;
  localparam int unsigned LEAF_FARROW = 3;
  localparam int unsigned LEAVES = 4;
  localparam int unsigned TAP_ROUND = HORNER_UPDATE + FARROW_TAPS + 1;
  localparam int unsigned PIPE_DEPTH = RAM_READ_LATENCY + 1;

  typedef logic signed [LAG_WIDTH-1:0] lag_t;

  localparam lag_t MAX_LAG = lag_t'(ALIGN_MAX_LAG);

  // micro-steps of the fit and the gain
  localparam int unsigned FIT_WAIT = 5;
  localparam int unsigned FIT_RANGE = 6;
  localparam int unsigned GAIN_RE_WAIT = 4;
  localparam int unsigned GAIN_IM_LOAD = 5;
  localparam int unsigned GAIN_IM_WAIT = 6;
  localparam int unsigned GAIN_END = 7;

  typedef logic signed [POSITION_WIDTH-1:0] position_t;
  typedef logic signed [ACC_WIDTH-1:0] wide_t;
  typedef logic signed [TAP_WIDTH-1:0] tap_t;
  typedef logic signed [ROUND_WIDTH-1:0] round_t;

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

  // reset tree
  logic [LEAVES-1:0] leaf_rst_n;
  logic control_rst_n;

  state_e state;
  logic [STEP_WIDTH-1:0] step;
  logic [$clog2(PASSES)-1:0] pass;
  logic [1:0] order;
  logic acked;


  localparam logic signed [ROUND_WIDTH:0] ROUND_MAX = (ROUND_WIDTH + 1)'(SAMPLE_MAX);

  function automatic logic signed [MAC_WIDTH-1:0] operand(
      input logic signed [SAMPLE_WIDTH-1:0] value);
    return MAC_WIDTH'(value);
  endfunction

  // Round half up and saturate symmetrically. The argument is the accumulator shifted right by
  // one bit less than the rounding point, so only its low bits are added and the rest only
  // decide the saturation.
  function automatic sample_t round_scaled(input wide_t scaled);
    logic fits;
    logic signed [ROUND_WIDTH:0] widened;
    logic signed [ROUND_WIDTH:0] rounded;
    fits = (&scaled[ACC_WIDTH-1:ROUND_WIDTH-1]) || !(|scaled[ACC_WIDTH-1:ROUND_WIDTH-1]);
    widened = (ROUND_WIDTH + 1)'(round_t'(scaled[ROUND_WIDTH-1:0]));
    rounded = (widened + 1) >>> 1;
    if (!fits) begin
      return scaled[ACC_WIDTH-1] ? -sample_t'(SAMPLE_MAX) : sample_t'(SAMPLE_MAX);
    end
    if (rounded > ROUND_MAX) begin
      return sample_t'(SAMPLE_MAX);
    end
    if (rounded < -ROUND_MAX) begin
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

  // search results
  logic [ENV_WIDTH-1:0] envelopes[WINDOW_ENVS];
  logic [ENV_WIDTH-1:0] ref_envelopes[2];
  logic signed [LAG_WIDTH-1:0] delay;
  logic [CORR_WIDTH-1:0] best_value;
  logic [CORR_WIDTH-1:0] left_value;
  logic [CORR_WIDTH-1:0] right_value;
  logic ref_ready;
  logic first_issue;

  // fit, horner and gain results
  logic divide_done;
  logic tap_write;
  logic [2:0] tap_index;
  tap_t tap_value;
  logic [MU_WIDTH-1:0] mu;
  logic signed [LAG_WIDTH-1:0] base;

  // filter geometry and window
  logic descending;
  logic phase_skip;
  position_t first_word;
  tap_t taps[FARROW_TAPS];
  logic shifted;
  logic hold_valid;
  logic [3:0] window_count;
  logic [1:0] window_phase;
  logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] filter_a_re;
  logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] filter_a_im;
  logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] filter_b_re;
  logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] filter_b_im;
  logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] filter_c_re;
  logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] filter_c_im;

  // filter and apply outputs
  position_t read_word;
  position_t out_sample;
  iq_t round_sample[2];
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

  logic quiet;
  logic abort_now;

  hmp_reset_leaves #(
      .LEAVES(LEAVES)
  ) u_reset_leaves (
      .clk(clk),
      .rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  assign control_rst_n = leaf_rst_n[LEAF_CONTROL];

  assign abort_now = phase.abort & ~acked;
  assign quiet = ~(|obs_slot_pipe) & ~(|ref_slot_pipe) & ~(|issue_pipe) & ~mac.enable &
      ~hold_valid & ~shifted & ~ref_ready & ~pending;

  // phase control
  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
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
              end else if (delay == -MAX_LAG || delay == MAX_LAG) begin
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
            if (step == STEP_WIDTH'(TAP_ROUND - 1)) begin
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
    if (!control_rst_n || abort_now) begin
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


  // correlation search
  hmp_align_search #(
      .LAG_WIDTH  (LAG_WIDTH),
      .PASS_WIDTH ($bits(pass)),
      .ENV_WIDTH  (ENV_WIDTH),
      .CORR_WIDTH (CORR_WIDTH),
      .WINDOW_ENVS(WINDOW_ENVS)
  ) u_search (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_SEARCH]),
      .searching(state == STATE_SEARCH),
      .scanning(state == STATE_SCAN),
      .pass(pass),
      .slot(step[2:0]),
      .obs_arrive(obs_arrive),
      .ref_arrive(ref_arrive),
      .obs_data(obs_data),
      .ref_data(ref_ram.rdata),
      .acc_re(mac.acc_re),
      .acc_im(mac.acc_im),
      .envelopes(envelopes),
      .ref_envelopes(ref_envelopes),
      .delay(delay),
      .best_value(best_value),
      .left_value(left_value),
      .right_value(right_value)
  );

  assign cfg.align_delay = delay;

  always_ff @(posedge clk) begin
    if (!control_rst_n || abort_now) begin
      ref_ready <= 1'b0;
    end else begin
      ref_ready <= ref_arrive && state == STATE_SEARCH;
    end
  end

  // parabolic fit, horner steps and gain
  hmp_align_fit #(
      .CAPTURE_LEN(CAPTURE_LEN),
      .STEP_WIDTH(STEP_WIDTH),
      .LAG_WIDTH(LAG_WIDTH),
      .CORR_WIDTH(CORR_WIDTH),
      .MU_WIDTH(MU_WIDTH),
      .INDEX_WIDTH(INDEX_WIDTH),
      .POSITION_WIDTH(POSITION_WIDTH),
      .TAP_CENTRE(TAP_CENTRE),
      .HORNER_UPDATE(HORNER_UPDATE),
      .FIT_WAIT(FIT_WAIT),
      .FIT_RANGE(FIT_RANGE),
      .GAIN_RE_WAIT(GAIN_RE_WAIT),
      .GAIN_IM_LOAD(GAIN_IM_LOAD)
  ) u_fit (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_FIT]),
      .fitting(state == STATE_FIT),
      .tapping(state == STATE_TAPS),
      .gaining(state == STATE_GAIN),
      .step(step),
      .order(order),
      .delay(delay),
      .best_value(best_value),
      .left_value(left_value),
      .right_value(right_value),
      .acc_re(mac.acc_re),
      .acc_im(mac.acc_im),
      .divide_done(divide_done),
      .tap_write(tap_write),
      .tap_index(tap_index),
      .tap_value(tap_value),
      .frac(cfg.align_frac),
      .gain(cfg.align_gain),
      .n_first(cfg.n_first),
      .n_last(cfg.n_last),
      .mu(mu),
      .base(base)
  );

  // farrow taps and filter window
  hmp_align_farrow #(
      .CAPTURE_LEN(CAPTURE_LEN),
      .LAG_WIDTH(LAG_WIDTH),
      .POSITION_WIDTH(POSITION_WIDTH),
      .TAP_CENTRE(TAP_CENTRE)
  ) u_farrow (
      .clk(clk),
      .rst_n(leaf_rst_n[LEAF_FARROW]),
      .flush(abort_now),
      .fitting(state == STATE_FIT),
      .tapping(state == STATE_TAPS),
      .filtering(state == STATE_FILTER),
      .last_order(order == 2'd0),
      .base(base),
      .tap_write(tap_write),
      .tap_index(tap_index),
      .tap_value(tap_value),
      .obs_arrive(obs_arrive),
      .obs_data(obs_data),
      .descending(descending),
      .phase_skip(phase_skip),
      .first_word(first_word),
      .taps(taps),
      .shifted(shifted),
      .hold_valid(hold_valid),
      .window_count(window_count),
      .window_phase(window_phase),
      .a_re(filter_a_re),
      .a_im(filter_a_im),
      .b_re(filter_b_re),
      .b_im(filter_b_im),
      .c_re(filter_c_re),
      .c_im(filter_c_im)
  );

  // array operations
  always_ff @(posedge clk) begin
    if (!control_rst_n || abort_now) begin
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
          mac.a_re[lane] <= filter_a_re[lane];
          mac.a_im[lane] <= filter_a_im[lane];
          mac.b_re[lane] <= filter_b_re[lane];
          mac.b_im[lane] <= filter_b_im[lane];
          mac.c_re[lane] <= filter_c_re[lane];
          mac.c_im[lane] <= filter_c_im[lane];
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


  always_ff @(posedge clk) begin
    if (!control_rst_n) begin
      read_word <= '0;
    end else if (state == STATE_TAPS) begin
      read_word <= first_word;
    end else if (state == STATE_FILTER && obs_slot) begin
      read_word <= descending ? read_word - 1'b1 : read_word + 1'b1;
    end
  end


  // filter and apply outputs in pairs, written at once or, after a read request, in the next cycle
  // the filter shares the first rounding pair with the gain
  always_comb begin
    if (state == STATE_APPLY) begin
      round_sample[0].i = round_scaled(wide_t'(mac.acc_re[0]) >>> (ALIGN_GAIN_FRAC - 1));
      round_sample[0].q = round_scaled(wide_t'(mac.acc_im[0]) >>> (ALIGN_GAIN_FRAC - 1));
    end else begin
      round_sample[0].i = round_scaled(wide_t'(mac.acc_re[result_lane]) >>> (FILTER_SHIFT - 1));
      round_sample[0].q = round_scaled(wide_t'(mac.acc_im[result_lane]) >>> (FILTER_SHIFT - 1));
    end
    round_sample[1].i = round_scaled(wide_t'(mac.acc_re[1]) >>> (ALIGN_GAIN_FRAC - 1));
    round_sample[1].q = round_scaled(wide_t'(mac.acc_im[1]) >>> (ALIGN_GAIN_FRAC - 1));
  end

  assign out_valid = out_sample >= 0 && out_sample < position_t'(CAPTURE_LEN);
  assign out_first = out_sample[0] == descending;
  assign out_kept = out_sample >= position_t'(cfg.n_first) && out_sample <= position_t'(cfg.n_last);
  assign out_value = out_kept ? round_sample[0] : '0;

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
      pair_data = {round_sample[1], round_sample[0]};
      pair_word = apply_word;
    end else begin
      pair_data = descending ? {first_half, out_value} : {out_value, first_half};
      pair_word = WORD_BITS'(out_sample >>> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!control_rst_n || abort_now) begin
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

  // output positions, set by the taps and gain steps before their passes read them
  always_ff @(posedge clk) begin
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

  always_ff @(posedge clk) begin
    if (state == STATE_FILTER && result_valid && out_valid && out_first) begin
      first_half <= out_value;
    end
  end

endmodule
