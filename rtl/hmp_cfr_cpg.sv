module hmp_cfr_cpg
  import hmp_pkg::*;
#(
    parameter int unsigned NUM_CPG = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CPG-1:0] gen_rst_n,
    hmp_cfr_pulse_if.cpg pulse,
    hmp_iq_if.source out,
    hmp_cfr_cfg_if.cpg cfg,
    hmp_win_if.slave pulse_win
);

  localparam int unsigned WORD_WIDTH = 2 * IQ_WIDTH;
  localparam int unsigned WORD_INDEX_WIDTH = $clog2(PULSE_WORDS);
  localparam int unsigned TAP_WIDTH = $clog2(PULSE_TAPS);
  localparam int unsigned AMPLITUDE_SHIFT = SAMPLE_WIDTH - PULSE_AMPLITUDE_WIDTH;
  localparam int unsigned GAIN_SUM_WIDTH = PULSE_AMPLITUDE_WIDTH + 1;
  localparam int unsigned TERM_WIDTH = PULSE_TAP_WIDTH + PULSE_AMPLITUDE_WIDTH + 1;

  // main delay: pulse term m of the peak in pair j meets pair j - 64 + m. A pulse starts one clock
  // ahead of its pair.
  localparam int unsigned GEN_LATENCY = 5;
  localparam int unsigned START_LEAD = 1;
  localparam int unsigned MAIN_DELAY = PULSE_WORDS / 2 + GEN_LATENCY - START_LEAD;
  localparam int unsigned DELAY_WORDS = 256;
  localparam int unsigned DELAY_ADDR_WIDTH = $clog2(DELAY_WORDS);
  localparam int unsigned READ_LAG = MAIN_DELAY - 2;

  // The main term and the generator terms are summed in groups of three, and the group sums are
  // added, rounded and saturated into the output register.
  localparam int unsigned OPERANDS = NUM_CPG + 1;
  localparam int unsigned GROUP_SIZE = 3;
  localparam int unsigned GROUPS = (OPERANDS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned SUM_WIDTH = TERM_WIDTH + $clog2(NUM_CPG + 1) + 1;
  localparam int unsigned CHANNELS = 2 * LANES;
  localparam int unsigned OUT_SHIFT = PULSE_TAP_WIDTH + PULSE_AMPLITUDE_WIDTH - SAMPLE_WIDTH - 1;
  localparam logic [SUM_WIDTH-1:0] ROUND_HALF = SUM_WIDTH'(1 << (OUT_SHIFT - 1));
  localparam int unsigned OUT_DELAY = MAIN_DELAY + 2;
  localparam int unsigned AGE_WIDTH = $clog2(OUT_DELAY);

  // table banks and write tracking
  logic active_bank;
  logic [PULSE_TAPS-1:0] written;
  logic table_complete;
  logic table_partial;
  logic marked;
  logic flip;
  logic start_bank;

  // pulse table window: every copy takes the access in a clock without a read
  logic [NUM_CPG-1:0] reading;
  logic request_busy;
  logic request_write;
  logic [TAP_WIDTH-1:0] request_tap;
  logic [NUM_CPG-1:0] pending;
  logic read_pending;
  logic accept;
  logic [TAP_WIDTH-1:0] access_tap;
  logic [NUM_CPG-1:0] free;
  logic [NUM_CPG-1:0] lowest_free;
  logic lower_reading;
  logic [NUM_CPG-1:0] write_grant;
  logic read_now;
  logic [NUM_CPG-1:0] read_grant;
  logic [NUM_CPG-1:0] held_access;
  logic [NUM_CPG-1:0] request_access;
  logic [NUM_CPG-1:0] access;
  logic held_last;
  logic request_last;
  logic write_last;
  logic read_issued;
  logic [NUM_CPG-1:0] read_source;
  logic read_high;

  assign accept = pulse_win.req & ~request_busy & ~pulse_win.ack;
  assign access_tap = request_tap;

  // A new request finds no pending copy and no pending read, because the previous one was
  // acknowledged only after both had cleared, so its grants are ORed in.
  always_comb begin
    free = ~reading;
    lower_reading = 1'b1;
    for (int index = 0; index < NUM_CPG; index++) begin
      lowest_free[index] = lower_reading;
      lower_reading = lower_reading & reading[index];
    end
    read_now = read_pending | (accept & ~request_write);
    write_grant = free & (pending | {NUM_CPG{accept & request_write}});
    read_grant = free & lowest_free & {NUM_CPG{read_now}};
  end

  // The same grants regrouped for the macro enables, so that req enters at the last gate.
  assign held_access = free & (pending | (lowest_free & {NUM_CPG{read_pending}}));
  assign request_access = free & (lowest_free | {NUM_CPG{request_write}});
  assign access = held_access | (request_access & {NUM_CPG{accept}});

  assign held_last = (pending != '0) && ((pending & reading) == '0);
  assign request_last = request_write && (reading == '0);
  assign write_last = held_last | (accept & request_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_busy <= 1'b0;
      request_write <= 1'b0;
      pending <= '0;
      read_pending <= 1'b0;
      read_issued <= 1'b0;
      pulse_win.ack <= 1'b0;
    end else begin
      request_write <= pulse_win.write;
      if (accept) begin
        request_busy <= 1'b1;
      end else if (pulse_win.ack) begin
        request_busy <= 1'b0;
      end
      pending <= (pending | {NUM_CPG{accept & request_write}}) & ~write_grant;
      read_pending <= read_now & (read_grant == '0);
      read_issued <= read_grant != '0;
      pulse_win.ack <= write_last | read_issued;
    end
  end

  // The register file holds the window address, data and direction from the cycle before req rises,
  // so they are registered in every cycle and only the registered copies drive the grants, the macro
  // pins and the write tracking.
  always_ff @(posedge clk) begin
    if (!request_busy) begin
      request_tap <= pulse_win.addr[TAP_WIDTH-1:0];
    end
    if (read_grant != '0) begin
      read_source <= read_grant;
      read_high   <= ~access_tap[0];
    end
  end

  assign pulse_win.err = 1'b0;

  // Tap t sits in word (t + 1) / 2, even taps in the high half. Every generator registers the
  // word, half, data and direction of the window, and the shadow bank of the next clock, in its own
  // copy.
  logic [TAP_WIDTH-1:0] window_tap;
  logic [WORD_INDEX_WIDTH-1:0] window_word;
  logic window_low;

  assign window_tap  = pulse_win.addr[TAP_WIDTH-1:0];
  assign window_word = WORD_INDEX_WIDTH'((TAP_WIDTH'(1) + window_tap) >> 1);
  assign window_low  = window_tap[0];

  // Table tracking and the bank flip take the start mark, one clock ahead of the marked pair like a pulse
  // start, so a peak in the marked pair starts on the new bank.
  logic table_mark;

  assign marked = pulse.valid & pulse.mark;
  assign table_mark = pulse.start_mark;
  assign flip = table_mark & table_complete;
  assign start_bank = flip ? ~active_bank : active_bank;

  // The written flag of a tap is set one clock after the last copy took the write and is ORed into
  // the tracking in that clock, so req has no path into the 255 flags. The registered tap is still
  // held then, because the request stays busy through its acknowledge.
  logic write_done;
  logic [PULSE_TAPS-1:0] written_now;

  always_comb begin
    written_now = written;
    if (write_done) begin
      written_now[access_tap] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
      written <= '0;
      write_done <= 1'b0;
      table_complete <= 1'b0;
      table_partial <= 1'b0;
      cfg.table_valid <= 1'b0;
      cfg.table_error <= 1'b0;
    end else begin
      table_complete  <= &written_now;
      table_partial   <= |written_now;
      cfg.table_error <= table_mark & ~table_complete & table_partial;
      write_done      <= write_last & ~table_mark;
      written         <= table_mark ? '0 : written_now;
      if (flip) begin
        active_bank <= ~active_bank;
        cfg.table_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse.table_ready <= 1'b0;
    end else begin
      pulse.table_ready <= cfg.table_valid | (&written_now);
    end
  end

  // Amplitude rounded once for all generators. It arrives with the pair, one clock after the start,
  // and is registered here, so the gain registers of the generators take it two clocks after the
  // start.
  localparam logic signed [PULSE_AMPLITUDE_WIDTH-1:0] AMPLITUDE_MAX = (1 << (PULSE_AMPLITUDE_WIDTH - 1)) - 1;

  function automatic logic signed [PULSE_AMPLITUDE_WIDTH-1:0] round_amplitude(sample_t value);
    logic signed [SAMPLE_WIDTH:0] rounded;
    rounded = ((SAMPLE_WIDTH + 1)'(value) + (SAMPLE_WIDTH + 1)'((1 << AMPLITUDE_SHIFT) >> 1)) >>> AMPLITUDE_SHIFT;
    if (rounded > (SAMPLE_WIDTH + 1)'(AMPLITUDE_MAX)) begin
      return AMPLITUDE_MAX;
    end
    if (rounded < -(SAMPLE_WIDTH + 1)'(AMPLITUDE_MAX)) begin
      return -AMPLITUDE_MAX;
    end
    return rounded[PULSE_AMPLITUDE_WIDTH-1:0];
  endfunction

  logic signed [PULSE_AMPLITUDE_WIDTH-1:0] amplitude_i;
  logic signed [PULSE_AMPLITUDE_WIDTH-1:0] rounded_i;
  logic signed [PULSE_AMPLITUDE_WIDTH-1:0] rounded_q;
  logic signed [GAIN_SUM_WIDTH-1:0] amplitude_sum;
  logic signed [GAIN_SUM_WIDTH-1:0] amplitude_difference;

  assign rounded_i = round_amplitude(pulse.amplitude.i);
  assign rounded_q = round_amplitude(pulse.amplitude.q);

  always_ff @(posedge clk) begin
    amplitude_i <= rounded_i;
    amplitude_sum <= GAIN_SUM_WIDTH'(rounded_i) + GAIN_SUM_WIDTH'(rounded_q);
    amplitude_difference <= GAIN_SUM_WIDTH'(rounded_q) - GAIN_SUM_WIDTH'(rounded_i);
  end

  // generators
  logic [WORD_WIDTH-1:0] table_rdata[NUM_CPG];
  logic signed [TERM_WIDTH-1:0] term_i[NUM_CPG][LANES];
  logic signed [TERM_WIDTH-1:0] term_q[NUM_CPG][LANES];

  for (genvar index = 0; index < NUM_CPG; index++) begin : g_gen
    hmp_cfr_gen u_gen (
        .clk(clk),
        .rst_n(gen_rst_n[index]),
        .start(pulse.start[index]),
        .start_odd(pulse.odd),
        .start_bank(start_bank),
        .amplitude_i(amplitude_i),
        .amplitude_sum(amplitude_sum),
        .amplitude_difference(amplitude_difference),
        .window_write(pulse_win.write),
        .window_low(window_low),
        .window_word(window_word),
        .window_wdata(pulse_win.wdata),
        .window_bank(~start_bank),
        .reading(reading[index]),
        .access(access[index]),
        .table_rdata(table_rdata[index]),
        .term_i(term_i[index]),
        .term_q(term_q[index])
    );
  end

  // Window read data from the copy that took the read. The half of every copy is selected
  // and gated by its source flag before the copies are ORed, so no priority chain follows
  // the macro outputs, which have only the rest of the clock after their access time. The
  // source flags are one-hot, as the read grant is.
  logic [NUM_CPG-1:0][IQ_WIDTH-1:0] read_half;
  logic [IQ_WIDTH-1:0] read_word;
  logic [IQ_WIDTH-1:0] read_tap;

  for (genvar index = 0; index < NUM_CPG; index++) begin : g_read_half
    assign read_half[index] = {IQ_WIDTH{read_source[index]}} &
        (read_high ? table_rdata[index][WORD_WIDTH-1:IQ_WIDTH] : table_rdata[index][IQ_WIDTH-1:0]);
  end

  always_comb begin
    read_word = '0;
    for (int index = 0; index < NUM_CPG; index++) begin
      read_word |= read_half[index];
    end
  end

  always_ff @(posedge clk) begin
    if (read_issued) begin
      read_tap <= read_word;
    end
  end

  assign pulse_win.rdata = (pulse_win.ack && !request_write) ? read_tap : '0;

  // main delay in two-port ram, one lane per macro
  logic [DELAY_ADDR_WIDTH-1:0] write_pointer;
  logic [DELAY_ADDR_WIDTH-1:0] read_pointer;
  logic [IQ_WIDTH-1:0] delay_rdata[LANES];
  logic [IQ_WIDTH-1:0] delay_word[LANES];

  assign read_pointer = write_pointer - DELAY_ADDR_WIDTH'(READ_LAG);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else begin
      write_pointer <= write_pointer + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_delay
    hmp_ram_2p #(
        .WORDS(DELAY_WORDS),
        .WIDTH(IQ_WIDTH)
    ) u_delay (
        .clk  (clk),
        .write(1'b1),
        .waddr(write_pointer),
        .wdata(pulse.data[lane]),
        .read (1'b1),
        .raddr(read_pointer),
        .rdata(delay_rdata[lane])
    );

    always_ff @(posedge clk) begin
      delay_word[lane] <= delay_rdata[lane];
    end
  end

  // Valid and mark are counted rather than delayed. The stream valid stays high from its first cycle
  // until reset, and a commit marker cannot enter before the previous one has left the predistorter, so
  // an age since the first valid and an age of the one marker in flight carry both.
  logic [AGE_WIDTH-1:0] valid_age;
  logic [AGE_WIDTH-1:0] mark_age;
  logic mark_pending;
  logic main_valid;
  logic sum_valid;
  logic sum_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_age <= '0;
      mark_age <= '0;
      mark_pending <= 1'b0;
    end else begin
      if (pulse.valid && (valid_age != AGE_WIDTH'(OUT_DELAY - 1))) begin
        valid_age <= valid_age + 1'b1;
      end
      if (marked) begin
        mark_age <= '0;
        mark_pending <= 1'b1;
      end else if (mark_pending) begin
        mark_age <= mark_age + 1'b1;
        if (sum_mark) begin
          mark_pending <= 1'b0;
        end
      end
    end
  end

  assign main_valid = valid_age >= AGE_WIDTH'(MAIN_DELAY);
  assign sum_valid  = valid_age == AGE_WIDTH'(OUT_DELAY - 1);
  assign sum_mark   = mark_pending && (mark_age == AGE_WIDTH'(OUT_DELAY - 2));

  // The products are exact, so every partial sum in SUM_WIDTH bits is exact too.
  logic signed [SUM_WIDTH-1:0] group_sum[CHANNELS][GROUPS];
  logic signed [SUM_WIDTH-1:0] total[CHANNELS];

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    localparam int unsigned LANE = channel / 2;
    localparam bit IS_Q = (channel % 2) == 1;

    logic signed [SAMPLE_WIDTH-1:0] main_sample;
    logic signed [SUM_WIDTH-1:0] operand[OPERANDS];

    assign main_sample = main_valid ?
        (IS_Q ? delay_word[LANE][IQ_WIDTH-1:SAMPLE_WIDTH] : delay_word[LANE][SAMPLE_WIDTH-1:0]) : '0;

    // operand 0 is the main term with the rounding constant, then one per generator
    always_comb begin
      operand[0] = (SUM_WIDTH'(main_sample) <<< OUT_SHIFT) | ROUND_HALF;
      for (int index = 0; index < NUM_CPG; index++) begin
        operand[index+1] = SUM_WIDTH'(IS_Q ? term_q[index][LANE] : term_i[index][LANE]);
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int unsigned FIRST = group * GROUP_SIZE;
      localparam int unsigned LEFT = OPERANDS - FIRST;
      localparam int unsigned COUNT = (LEFT < GROUP_SIZE) ? LEFT : GROUP_SIZE;

      logic signed [SUM_WIDTH-1:0] partial;

      always_comb begin
        partial = '0;
        for (int index = 0; index < COUNT; index++) begin
          partial = partial + operand[FIRST+index];
        end
      end

      always_ff @(posedge clk) begin
        group_sum[channel][group] <= partial;
      end
    end

    always_comb begin
      total[channel] = '0;
      for (int group = 0; group < GROUPS; group++) begin
        total[channel] = total[channel] + group_sum[channel][group];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
      out.mark  <= 1'b0;
      out.data  <= '0;
    end else begin
      out.valid <= sum_valid;
      out.mark  <= sum_mark;
      for (int lane = 0; lane < LANES; lane++) begin
        out.data[lane].i <= sum_valid ? saturate(64'(total[2*lane] >>> OUT_SHIFT)) : '0;
        out.data[lane].q <= sum_valid ? saturate(64'(total[2*lane+1] >>> OUT_SHIFT)) : '0;
      end
    end
  end

endmodule
