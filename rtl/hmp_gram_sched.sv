module hmp_gram_sched
  import hmp_pkg::*;
#(
    parameter int unsigned MEM_DEPTH = 4,
    parameter int unsigned SLOTS = 4,
    localparam int unsigned PAIRS = SLOTS / 2,
    localparam int unsigned SAMPLE_SELECT_WIDTH = $clog2(MEM_DEPTH + 1),
    localparam int unsigned POWER_SELECT_WIDTH = $clog2(POWERS),
    localparam int unsigned SLOT_SELECT_WIDTH = $clog2(SLOTS),
    localparam int unsigned LANE_WIDTH = $clog2(MAC_LANES),
    localparam int unsigned INDEX_WIDTH = CAP_ADDR_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    // stream control
    input logic start,
    input logic accumulate,
    input logic flush,
    input logic load_scale,
    input logic [INDEX_WIDTH-1:0] n_first,
    input logic [INDEX_WIDTH-1:0] n_last,
    output logic busy,

    hmp_ram_port_if.master ref_ram,
    hmp_ram_port_if.master obs_ram,

    // basis pipeline
    output logic early_arrival,
    output logic late_arrival,
    output logic peak_valid,
    output logic [PAIRS-1:0][SAMPLE_SELECT_WIDTH-1:0] pair_sample_y,
    output logic [SLOTS-1:0][SAMPLE_SELECT_WIDTH-1:0] slot_sample_rho,
    output logic [SLOTS-1:0][POWER_SELECT_WIDTH-1:0] slot_power,

    // lanes and write-out
    output logic issue,
    output logic issue_clear,
    output logic [SLOTS-1:0][SLOT_SELECT_WIDTH-1:0] lane_row,
    output logic [SLOTS-1:0][SLOT_SELECT_WIDTH-1:0] lane_column,
    output logic [SLOTS-1:0] lane_reference,
    output logic [MAC_LANES-1:0][POWER_SELECT_WIDTH-1:0] lane_row_power,
    output logic [MAC_LANES-1:0][POWER_SELECT_WIDTH-1:0] lane_column_power,
    output logic issue_last,
    output iq_t reference,
    output logic write_start,
    output logic [GRAM_ADDR_WIDTH-1:0] write_addr
);

  localparam int unsigned COEFS = COEF_PER_BRANCH * 2 * MEM_DEPTH;
  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;
  localparam int unsigned BRANCH_WIDTH = $clog2(BRANCHES);
  localparam int unsigned ORDER_WIDTH = $clog2(COEF_PER_BRANCH);
  localparam int unsigned COEF_WIDTH_LOCAL = $clog2(COEFS);
  localparam int unsigned CROSS_BASE = 528;
  localparam int unsigned SUB_WIDTH = 3;
  localparam int unsigned DIAG_SUBS = 7;
  localparam int unsigned BLOCK_SUBS = 4;
  // A pass must outlast the stage at which its lanes take the pass pattern, which moves on at
  // the end of the pass's stream.
  localparam int unsigned MIN_PASS_WORDS = 11;
  localparam int unsigned PAD_WIDTH = 4;

  // pipeline stages, in cycles after the sample slot
  localparam int unsigned STAGE_EARLY_ARRIVAL = RAM_READ_LATENCY;
  localparam int unsigned STAGE_PEAK = 13;
  localparam int unsigned STAGE_LATE_READ = 15;
  localparam int unsigned STAGE_LATE_ARRIVAL = STAGE_LATE_READ + RAM_READ_LATENCY;
  localparam int unsigned STAGE_SELECT = 19;
  localparam int unsigned STAGE_CONFIG = 20;
  localparam int unsigned STAGE_REF_READ = 20;
  localparam int unsigned STAGE_REF_ARRIVAL = STAGE_REF_READ + RAM_READ_LATENCY;
  localparam int unsigned STAGE_ISSUE = 23;
  localparam int unsigned STAGE_WRITE = STAGE_ISSUE + MAC_LATENCY;
  localparam int unsigned STAGES = STAGE_WRITE + 1;

  typedef struct packed {
    logic word;
    logic pass;
    logic range;
    logic row;
    logic clear;
    logic last;
  } flags_t;

  typedef enum logic {
    PASS_DIAG  = 1'b0,
    PASS_BLOCK = 1'b1
  } pass_kind_e;

  typedef struct packed {
    logic second;
    logic [ORDER_WIDTH-1:0] order;
  } slot_t;

  typedef struct packed {
    logic [SLOT_SELECT_WIDTH-1:0] row;
    logic [SLOT_SELECT_WIDTH-1:0] column;
    logic to_reference;
  } lane_t;

  typedef struct packed {
    pass_kind_e kind;
    logic [SUB_WIDTH-1:0] sub;
    logic [BRANCH_WIDTH-1:0] branch_a;
    logic [BRANCH_WIDTH-1:0] branch_b;
  } pass_t;

  typedef struct packed {
    slot_t [SLOTS-1:0] slots;
    lane_t [MAC_LANES-1:0] lanes;
  } pattern_t;

  typedef logic [COEFS-1:0][GRAM_ADDR_WIDTH-1:0] word_table_t;

  // stream state
  logic active_q;
  logic accumulate_q;
  logic padding_q;
  logic half_q;
  logic [CAP_ADDR_WIDTH-1:0] word_q;
  logic [PAD_WIDTH-1:0] pad_left_q;
  logic [PAD_WIDTH-1:0] pad_words_q;
  logic [CAP_ADDR_WIDTH-1:0] word_first_q;
  logic [CAP_ADDR_WIDTH-1:0] word_last_q;
  logic [INDEX_WIDTH-1:0] first_q;
  logic [INDEX_WIDTH-1:0] last_q;
  logic [INDEX_WIDTH:0] row_first_q;
  logic [INDEX_WIDTH-1:0] sample;
  logic [CAP_ADDR_WIDTH:0] span_words;
  flags_t stream_flags;
  flags_t flags_q[1:STAGES-1];
  logic pipe_busy;

  // pass state
  pass_kind_e kind_q;
  logic [SUB_WIDTH-1:0] sub_q;
  logic [BRANCH_WIDTH-1:0] branch_a_q;
  logic [BRANCH_WIDTH-1:0] branch_b_q;
  logic pass_end;
  logic final_pass;

  // read ports
  logic early_read;
  logic late_read;
  logic ref_read;
  logic [CAP_ADDR_WIDTH-1:0] late_addr;
  logic [CAP_ADDR_WIDTH-1:0] ref_addr;
  logic [CAP_ADDR_WIDTH-1:0] late_next_q;
  logic [CAP_ADDR_WIDTH-1:0] ref_next_q;
  iq_t reference_q;
  iq_t reference_high_q;

  // configuration
  pass_t pass_now;
  pattern_t pattern_now;
  logic [PAIRS-1:0][SAMPLE_SELECT_WIDTH-1:0] pair_sample_y_q;
  logic [SLOTS-1:0][SAMPLE_SELECT_WIDTH-1:0] slot_sample_rho_q;
  logic [SLOTS-1:0][POWER_SELECT_WIDTH-1:0] slot_power_q;
  lane_t lane_q[MAC_LANES];
  logic [POWER_SELECT_WIDTH-1:0] lane_row_power_q[MAC_LANES];
  logic [POWER_SELECT_WIDTH-1:0] lane_column_power_q[MAC_LANES];
  pass_t config_pass_q;

  // write-out addresses
  pass_t write_pass_q;
  logic [LANE_WIDTH-1:0] address_lane_q;
  logic [LANE_WIDTH-1:0] address_lane;
  logic [GRAM_ADDR_WIDTH-1:0] write_addr_q;

  // sample slot flags
  assign sample = {word_q, half_q};
  assign span_words = (CAP_ADDR_WIDTH + 1)'(n_last[INDEX_WIDTH-1:1]) - (CAP_ADDR_WIDTH + 1)'(
      n_first[INDEX_WIDTH-1:1]) + (CAP_ADDR_WIDTH + 1)'(1);

  always_comb begin
    stream_flags = '0;
    if (active_q && !padding_q) begin
      stream_flags.word  = !half_q;
      stream_flags.pass  = !half_q && (word_q == word_first_q);
      stream_flags.range = (sample >= first_q) && (sample <= last_q);
      if (accumulate_q) begin
        stream_flags.row   = ((INDEX_WIDTH + 1)'(sample) >= row_first_q) && (sample <= last_q);
        stream_flags.clear = ((INDEX_WIDTH + 1)'(sample) == row_first_q);
        stream_flags.last  = (sample == last_q);
      end
    end
    stream_flags.clear = stream_flags.clear && stream_flags.row;
    stream_flags.last  = stream_flags.last && stream_flags.row;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int stage = 1; stage < STAGES; stage++) begin
        flags_q[stage] <= '0;
      end
    end else begin
      flags_q[1] <= stream_flags;
      for (int stage = 2; stage < STAGES; stage++) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  always_comb begin
    pipe_busy = 1'b0;
    for (int stage = 1; stage < STAGES; stage++) begin
      pipe_busy = pipe_busy || (flags_q[stage] != '0);
    end
  end

  assign busy = active_q || pipe_busy;

  // stream of word slots, a pass is its words and at least one idle word
  assign pass_end = active_q && padding_q && half_q && (pad_left_q == '0);
  assign final_pass = !accumulate_q || ((kind_q == PASS_BLOCK) && (sub_q == SUB_WIDTH'(BLOCK_SUBS - 1))
      && (32'(branch_a_q) == BRANCHES - 2));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active_q <= 1'b0;
      accumulate_q <= 1'b0;
      padding_q <= 1'b0;
      half_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      accumulate_q <= accumulate;
      padding_q <= 1'b0;
      half_q <= 1'b0;
    end else if (active_q) begin
      half_q <= !half_q;
      if (half_q) begin
        if (!padding_q && (word_q == word_last_q)) begin
          padding_q <= 1'b1;
        end else if (pass_end) begin
          padding_q <= 1'b0;
          active_q  <= !final_pass;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      word_q <= n_first[INDEX_WIDTH-1:1];
      word_first_q <= n_first[INDEX_WIDTH-1:1];
      word_last_q <= n_last[INDEX_WIDTH-1:1];
      first_q <= n_first;
      last_q <= n_last;
      row_first_q <= (INDEX_WIDTH + 1)'(n_first) + (INDEX_WIDTH + 1)'(MEM_DEPTH);
      if (span_words >= (CAP_ADDR_WIDTH + 1)'(MIN_PASS_WORDS - 1)) begin
        pad_words_q <= PAD_WIDTH'(1);
      end else begin
        pad_words_q <= PAD_WIDTH'((CAP_ADDR_WIDTH + 1)'(MIN_PASS_WORDS) - span_words);
      end
    end else if (active_q && half_q) begin
      if (!padding_q) begin
        if (word_q == word_last_q) begin
          pad_left_q <= pad_words_q - PAD_WIDTH'(1);
        end else begin
          word_q <= word_q + CAP_ADDR_WIDTH'(1);
        end
      end else if (pad_left_q != '0) begin
        pad_left_q <= pad_left_q - PAD_WIDTH'(1);
      end else begin
        word_q <= word_first_q;
      end
    end
  end

  // pass order: diagonal pairs of branches, then every block above the diagonal
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      kind_q <= PASS_DIAG;
      sub_q <= '0;
      branch_a_q <= '0;
      branch_b_q <= BRANCH_WIDTH'(1);
    end else if (pass_end && accumulate_q && !final_pass) begin
      if (kind_q == PASS_DIAG) begin
        if (sub_q != SUB_WIDTH'(DIAG_SUBS - 1)) begin
          sub_q <= sub_q + SUB_WIDTH'(1);
        end else if (32'(branch_b_q) != BRANCHES - 1) begin
          sub_q <= '0;
          branch_a_q <= branch_a_q + BRANCH_WIDTH'(2);
          branch_b_q <= branch_b_q + BRANCH_WIDTH'(2);
        end else begin
          kind_q <= PASS_BLOCK;
          sub_q <= '0;
          branch_a_q <= '0;
          branch_b_q <= BRANCH_WIDTH'(1);
        end
      end else if (sub_q != SUB_WIDTH'(BLOCK_SUBS - 1)) begin
        sub_q <= sub_q + SUB_WIDTH'(1);
      end else if (32'(branch_b_q) != BRANCHES - 1) begin
        sub_q <= '0;
        branch_b_q <= branch_b_q + BRANCH_WIDTH'(1);
      end else begin
        sub_q <= '0;
        branch_a_q <= branch_a_q + BRANCH_WIDTH'(1);
        branch_b_q <= branch_a_q + BRANCH_WIDTH'(2);
      end
    end
  end

  // capture ram reads: early for the magnitude, late for the sample, then the reference
  assign early_read = stream_flags.word;
  assign late_read  = accumulate_q && flags_q[STAGE_LATE_READ].word;
  assign ref_read   = accumulate_q && flags_q[STAGE_REF_READ].word;
  assign late_addr  = flags_q[STAGE_LATE_READ].pass ? word_first_q : late_next_q;
  assign ref_addr   = flags_q[STAGE_REF_READ].pass ? word_first_q : ref_next_q;

  always_ff @(posedge clk) begin
    if (late_read) begin
      late_next_q <= late_addr + CAP_ADDR_WIDTH'(1);
    end
    if (ref_read) begin
      ref_next_q <= ref_addr + CAP_ADDR_WIDTH'(1);
    end
  end

  assign obs_ram.enable = early_read || late_read;
  assign obs_ram.write = 1'b0;
  assign obs_ram.addr = early_read ? word_q : late_addr;
  assign obs_ram.wdata = '0;
  assign ref_ram.enable = ref_read;
  assign ref_ram.write = 1'b0;
  assign ref_ram.addr = ref_addr;
  assign ref_ram.wdata = '0;

  assign early_arrival = flags_q[STAGE_EARLY_ARRIVAL].word;
  assign late_arrival = accumulate_q && flags_q[STAGE_LATE_ARRIVAL].word;
  assign peak_valid = flags_q[STAGE_PEAK].range;

  always_ff @(posedge clk) begin
    if (accumulate_q && flags_q[STAGE_REF_ARRIVAL].word) begin
      reference_q <= ref_ram.rdata[IQ_WIDTH-1:0];
      reference_high_q <= ref_ram.rdata[CAP_DATA_WIDTH-1:IQ_WIDTH];
    end else begin
      reference_q <= reference_high_q;
    end
  end

  logic unused_ram;
  assign unused_ram = ^obs_ram.rdata;

  // slot and lane patterns of a pass
  function automatic pattern_t pass_pattern(pass_kind_e kind, logic [SUB_WIDTH-1:0] sub);
    slot_t [SLOTS-1:0] slot_pattern;
    lane_t [MAC_LANES-1:0] lane_pattern;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_pattern[slot] = '{second: 1'b0, order: ORDER_WIDTH'(slot)};
    end
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      lane_pattern[lane] = '{row: '0, column: '0, to_reference: 1'b0};
    end
    if (kind == PASS_DIAG) begin
      if (sub == SUB_WIDTH'(DIAG_SUBS - 1)) begin
        slot_pattern[0] = '{second: 1'b0, order: ORDER_WIDTH'(2)};
        slot_pattern[1] = '{second: 1'b0, order: ORDER_WIDTH'(3)};
        slot_pattern[2] = '{second: 1'b1, order: ORDER_WIDTH'(2)};
        slot_pattern[3] = '{second: 1'b1, order: ORDER_WIDTH'(3)};
        for (int lane = 0; lane < MAC_LANES; lane++) begin
          lane_pattern[lane] = '{row: SLOT_SELECT_WIDTH'(lane), column: '0, to_reference: 1'b1};
        end
      end else begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_pattern[slot].second = (sub >= SUB_WIDTH'(3));
        end
        case (sub)
          SUB_WIDTH'(0), SUB_WIDTH'(3): begin
            for (int lane = 0; lane < MAC_LANES; lane++) begin
              lane_pattern[lane] = '{
                  row: '0,
                  column: SLOT_SELECT_WIDTH'(lane),
                  to_reference: 1'b0
              };
            end
          end
          SUB_WIDTH'(1), SUB_WIDTH'(4): begin
            lane_pattern[0] = '{row: 2'd1, column: 2'd1, to_reference: 1'b0};
            lane_pattern[1] = '{row: 2'd1, column: 2'd2, to_reference: 1'b0};
            lane_pattern[2] = '{row: 2'd1, column: 2'd3, to_reference: 1'b0};
            lane_pattern[3] = '{row: 2'd2, column: 2'd2, to_reference: 1'b0};
          end
          default: begin
            lane_pattern[0] = '{row: 2'd2, column: 2'd3, to_reference: 1'b0};
            lane_pattern[1] = '{row: 2'd3, column: 2'd3, to_reference: 1'b0};
            lane_pattern[2] = '{row: 2'd0, column: 2'd0, to_reference: 1'b1};
            lane_pattern[3] = '{row: 2'd1, column: 2'd0, to_reference: 1'b1};
          end
        endcase
      end
    end else begin
      // two by two block, orders 2 i and 2 j upwards
      slot_pattern[0] = '{second: 1'b0, order: {sub[1], 1'b0}};
      slot_pattern[1] = '{second: 1'b0, order: {sub[1], 1'b1}};
      slot_pattern[2] = '{second: 1'b1, order: {sub[0], 1'b0}};
      slot_pattern[3] = '{second: 1'b1, order: {sub[0], 1'b1}};
      lane_pattern[0] = '{row: 2'd0, column: 2'd2, to_reference: 1'b0};
      lane_pattern[1] = '{row: 2'd0, column: 2'd3, to_reference: 1'b0};
      lane_pattern[2] = '{row: 2'd1, column: 2'd2, to_reference: 1'b0};
      lane_pattern[3] = '{row: 2'd1, column: 2'd3, to_reference: 1'b0};
    end
    return '{slots: slot_pattern, lanes: lane_pattern};
  endfunction

  function automatic logic [COEF_WIDTH_LOCAL-1:0] coef_index(
      logic [BRANCH_WIDTH-1:0] branch_a, logic [BRANCH_WIDTH-1:0] branch_b, slot_t pattern);
    logic [BRANCH_WIDTH-1:0] branch;
    branch = pattern.second ? branch_b : branch_a;
    return COEF_WIDTH_LOCAL'({branch, pattern.order});
  endfunction

  // entry (p, q) of the upper triangle is word p N - p (p - 1) / 2 + (q - p)
  function automatic word_table_t row_words();
    word_table_t words;
    for (int row = 0; row < COEFS; row++) begin
      words[row] = GRAM_ADDR_WIDTH'(row * COEFS - row * (row - 1) / 2 - row);
    end
    return words;
  endfunction

  localparam word_table_t ROW_WORD = row_words();

  function automatic logic [GRAM_ADDR_WIDTH-1:0] lane_word(pass_t pass,
                                                           logic [LANE_WIDTH-1:0] lane);
    pattern_t pattern;
    lane_t route;
    logic [COEF_WIDTH_LOCAL-1:0] row;
    logic [COEF_WIDTH_LOCAL-1:0] column;
    logic [GRAM_ADDR_WIDTH-1:0] word;
    pattern = pass_pattern(pass.kind, pass.sub);
    route = pattern.lanes[lane];
    row = coef_index(pass.branch_a, pass.branch_b, pattern.slots[route.row]);
    column = coef_index(pass.branch_a, pass.branch_b, pattern.slots[route.column]);
    if (route.to_reference) begin
      word = GRAM_ADDR_WIDTH'(CROSS_BASE) + GRAM_ADDR_WIDTH'(row);
    end else begin
      word = ROW_WORD[row] + GRAM_ADDR_WIDTH'(column);
    end
    return word;
  endfunction

  assign pass_now = '{kind: kind_q, sub: sub_q, branch_a: branch_a_q, branch_b: branch_b_q};
  assign pattern_now = pass_pattern(kind_q, sub_q);

  // The slot sources change one clock ahead of the lanes, because the first row of a pass
  // takes the power of the pass's first sample, which enters a slot's delay line at stage 20.
  always_ff @(posedge clk) begin
    if (load_scale) begin
      pair_sample_y_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_sample_rho_q[slot] <= '0;
        slot_power_q[slot] <= POWER_SELECT_WIDTH'(slot + 1);
      end
    end else if (flags_q[STAGE_SELECT].pass && accumulate_q) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [BRANCH_WIDTH-1:0] branch;
        slot_t pattern;
        pattern = pattern_now.slots[slot];
        branch  = pattern.second ? branch_b_q : branch_a_q;
        if (32'(branch) < MEM_DEPTH) begin
          slot_sample_rho_q[slot] <= SAMPLE_SELECT_WIDTH'(branch);
          slot_power_q[slot] <= POWER_SELECT_WIDTH'(pattern.order);
        end else begin
          slot_sample_rho_q[slot] <= SAMPLE_SELECT_WIDTH'(32'(branch) - MEM_DEPTH + 1);
          slot_power_q[slot] <= POWER_SELECT_WIDTH'(pattern.order) + POWER_SELECT_WIDTH'(1);
        end
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        logic [BRANCH_WIDTH-1:0] branch;
        branch = pattern_now.slots[2*pair].second ? branch_b_q : branch_a_q;
        if (32'(branch) < MEM_DEPTH) begin
          pair_sample_y_q[pair] <= SAMPLE_SELECT_WIDTH'(branch);
        end else begin
          pair_sample_y_q[pair] <= '0;
        end
      end
    end
  end

  // The lanes keep the powers of their own pass, because the slot sources of the next pass can
  // change in the clock before the last row of this pass issues.
  always_ff @(posedge clk) begin
    if (flags_q[STAGE_CONFIG].pass && accumulate_q) begin
      for (int lane = 0; lane < MAC_LANES; lane++) begin
        lane_q[lane] <= pattern_now.lanes[lane];
        lane_row_power_q[lane] <= slot_power_q[pattern_now.lanes[lane].row];
        lane_column_power_q[lane] <= slot_power_q[pattern_now.lanes[lane].column];
      end
      config_pass_q <= pass_now;
    end
    if (flags_q[STAGE_ISSUE].last) begin
      write_pass_q <= config_pass_q;
    end
  end

  // one gram word a clock for the lane written next, the first a clock before write_start
  assign address_lane = flags_q[STAGE_WRITE-1].last ? '0 : address_lane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_lane_q <= '0;
    end else begin
      address_lane_q <= address_lane + LANE_WIDTH'(1);
    end
  end

  always_ff @(posedge clk) begin
    write_addr_q <= lane_word(write_pass_q, address_lane);
  end

  assign pair_sample_y = pair_sample_y_q;
  assign slot_sample_rho = slot_sample_rho_q;
  assign slot_power = slot_power_q;

  for (genvar lane = 0; lane < MAC_LANES; lane++) begin : g_lane
    assign lane_row[lane] = lane_q[lane].row;
    assign lane_column[lane] = lane_q[lane].column;
    assign lane_reference[lane] = lane_q[lane].to_reference;
    assign lane_row_power[lane] = lane_row_power_q[lane];
    assign lane_column_power[lane] = lane_column_power_q[lane];
  end

  assign issue = flags_q[STAGE_ISSUE].row;
  assign issue_clear = flags_q[STAGE_ISSUE].clear;
  assign issue_last = flags_q[STAGE_ISSUE].last;
  assign reference = reference_q;
  assign write_start = flags_q[STAGE_WRITE].last;
  assign write_addr = write_addr_q;

endmodule
