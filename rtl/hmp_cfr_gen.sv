module hmp_cfr_gen
  import hmp_pkg::*;
#(
    localparam int unsigned WORD_WIDTH = 2 * IQ_WIDTH,
    localparam int unsigned TABLE_WORDS = 2 * PULSE_WORDS,
    localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_WORDS),
    localparam int unsigned INDEX_WIDTH = $clog2(PULSE_WORDS),
    localparam int unsigned GAIN_SUM_WIDTH = PULSE_AMPLITUDE_WIDTH + 1,
    localparam int unsigned PRODUCT_WIDTH = PULSE_TAP_WIDTH + PULSE_AMPLITUDE_WIDTH + 1,
    localparam int unsigned STORED_WIDTH = PRODUCT_WIDTH - 1
) (
    input logic clk,
    input logic rst_n,

    // pulse start
    input logic start,
    input logic start_odd,
    input logic start_bank,

    // rounded amplitude of the pulse, two clocks after its start
    input logic signed [PULSE_AMPLITUDE_WIDTH-1:0] amplitude_i,
    input logic signed [GAIN_SUM_WIDTH-1:0] amplitude_sum,
    input logic signed [GAIN_SUM_WIDTH-1:0] amplitude_difference,

    // window request, one clock ahead of the access
    input logic window_write,
    input logic window_low,
    input logic [INDEX_WIDTH-1:0] window_word,
    input logic [IQ_WIDTH-1:0] window_wdata,
    input logic window_bank,

    // table access in a clock without a pulse read
    output logic reading,
    input logic access,
    output logic [WORD_WIDTH-1:0] table_rdata,

    // -(c h) per lane
    output logic signed [PRODUCT_WIDTH-1:0] term_i[LANES],
    output logic signed [PRODUCT_WIDTH-1:0] term_q[LANES]
);

  localparam int unsigned TAP_WIDTH = PULSE_TAP_WIDTH;
  localparam int unsigned TAP_SUM_WIDTH = TAP_WIDTH + 1;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_READ,
    STATE_RETIRE
  } state_e;

  state_e state;
  logic [INDEX_WIDTH-1:0] index;
  logic bank;
  logic odd;

  // sequence: 128 reads then one retire clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      index <= '0;
      bank  <= 1'b0;
      odd   <= 1'b0;
    end else begin
      unique case (state)
        STATE_IDLE: begin
          if (start) begin
            state <= STATE_READ;
            index <= INDEX_WIDTH'(1);
            bank  <= start_bank;
            odd   <= start_odd;
          end
        end
        STATE_READ: begin
          index <= index + 1'b1;
          if (index == '1) begin
            state <= STATE_RETIRE;
          end
        end
        STATE_RETIRE: begin
          state <= STATE_IDLE;
        end
        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  assign reading = start | (state == STATE_READ);

  // Each table copy keeps its own register of the window request, so no register drives the pins
  // of every macro of the stage. The window holds the request steady from the clock before it rises.
  localparam int unsigned REQUEST_WIDTH = 3 + INDEX_WIDTH + IQ_WIDTH;

  logic access_write;
  logic access_low;
  logic access_bank;
  logic [INDEX_WIDTH-1:0] access_word;
  logic [IQ_WIDTH-1:0] access_wdata;

  hmp_keep_reg #(
      .WIDTH(REQUEST_WIDTH)
  ) u_request (
      .clk(clk),
      .d  ({window_write, window_low, window_bank, window_word, window_wdata}),
      .q  ({access_write, access_low, access_bank, access_word, access_wdata})
  );

  // table copy, active and shadow banks
  logic ram_enable;
  logic ram_write;
  logic [TABLE_ADDR_WIDTH-1:0] ram_addr;
  logic [WORD_WIDTH-1:0] ram_mask;
  logic [IQ_WIDTH-1:0] low_mask;

  assign ram_enable = reading | access;
  assign ram_write  = access & access_write & ~reading;
  assign low_mask   = {IQ_WIDTH{access_low}};
  assign ram_mask   = {~low_mask, low_mask};

  always_comb begin
    if (start) begin
      ram_addr = {start_bank, INDEX_WIDTH'(0)};
    end else if (state == STATE_READ) begin
      ram_addr = {bank, index};
    end else begin
      ram_addr = {access_bank, access_word};
    end
  end

  hmp_ram_1p #(
      .WORDS(TABLE_WORDS),
      .WIDTH(WORD_WIDTH)
  ) u_table (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .addr(ram_addr),
      .wdata({access_wdata, access_wdata}),
      .wmask(ram_mask),
      .rdata(table_rdata)
  );

  // read flags, aligned with the registered table word, and the step flag on to the products
  localparam int unsigned STEP_STAGES = 4;

  logic [1:0] word_pipe;
  logic [1:0] first_pipe;
  logic [STEP_STAGES-1:0] step_pipe;
  logic [1:0] odd_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_pipe  <= '0;
      first_pipe <= '0;
      step_pipe  <= '0;
      odd_pipe   <= '0;
    end else begin
      word_pipe  <= {word_pipe[0], reading};
      first_pipe <= {first_pipe[0], start};
      step_pipe  <= {step_pipe[STEP_STAGES-2:0], reading | (state == STATE_RETIRE)};
      odd_pipe   <= {odd_pipe[0], start ? start_odd : odd};
    end
  end

  // tap selection: word w holds tap 2w - 1 low and tap 2w high, of which the top bits take part
  typedef struct packed {
    logic signed [TAP_WIDTH-1:0] q;
    logic signed [TAP_WIDTH-1:0] i;
  } tap_t;

  function automatic tap_t top_bits(iq_t value);
    tap_t result;
    result.i = value.i[SAMPLE_WIDTH-1-:TAP_WIDTH];
    result.q = value.q[SAMPLE_WIDTH-1-:TAP_WIDTH];
    return result;
  endfunction

  // only the tap bits of the word are registered, the window read takes the macro output
  tap_t table_low;
  tap_t table_high;

  always_ff @(posedge clk) begin
    table_low  <= top_bits(table_rdata[IQ_WIDTH-1:0]);
    table_high <= top_bits(table_rdata[WORD_WIDTH-1:IQ_WIDTH]);
  end

  tap_t word_low;
  tap_t word_high;
  tap_t hold;
  tap_t [LANES-1:0] tap;
  tap_t [LANES-1:0] tap_q;

  assign word_low  = (word_pipe[1] && !first_pipe[1]) ? table_low : '0;
  assign word_high = word_pipe[1] ? table_high : '0;

  always_comb begin
    if (!step_pipe[1]) begin
      tap = '0;
    end else if (odd_pipe[1]) begin
      tap[0] = hold;
      tap[1] = word_low;
    end else begin
      tap[0] = word_low;
      tap[1] = word_high;
    end
  end

  // The selected taps and the sum of their components are registered, so every product
  // starts from registers and the tap pre-adder takes no time of the product clock.
  typedef logic signed [TAP_SUM_WIDTH-1:0] tap_sum_t;

  tap_sum_t [LANES-1:0] tap_sum_q;

  always_ff @(posedge clk) begin
    hold  <= word_high;
    tap_q <= tap;
    for (int lane = 0; lane < LANES; lane++) begin
      tap_sum_q[lane] <= tap_sum_t'(tap[lane].i) + tap_sum_t'(tap[lane].q);
    end
  end

  // Amplitude of the pulse, taken two clocks after the start, once the last product of the
  // previous pulse has been formed. It holds for the whole pulse, so it runs on a gated clock.
  // Every lane keeps its own copy of the gains beside its products, because one register
  // driving the products of both lanes through its Booth recoding missed timing after placement.
  localparam int unsigned GAINS_WIDTH = PULSE_AMPLITUDE_WIDTH + 2 * GAIN_SUM_WIDTH;

  logic signed [PULSE_AMPLITUDE_WIDTH-1:0] gain_i[LANES];
  logic signed [GAIN_SUM_WIDTH-1:0] gain_sum[LANES];
  logic signed [GAIN_SUM_WIDTH-1:0] gain_difference[LANES];
  logic gain_clk;

  hmp_clock_gate u_gain_gate (
      .clk(clk),
      .enable(first_pipe[1]),
      .gated_clk(gain_clk)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_gain
    logic [GAINS_WIDTH-1:0] gains;

    hmp_keep_reg #(
        .WIDTH(GAINS_WIDTH)
    ) u_gain (
        .clk(gain_clk),
        .d  ({amplitude_i, amplitude_sum, amplitude_difference}),
        .q  (gains)
    );

    assign {gain_i[lane], gain_sum[lane], gain_difference[lane]} = gains;
  end

  // Three products per lane from the registered tap sum, with c = a + jb and h = x + jy:
  // common a (x + y), y (a + b) and x (b - a), so that y (a + b) - common = b y - a x and
  // -(common + x (b - a)) = -(a y + b x). Each product and term fits PRODUCT_WIDTH. The products are
  // registered before the terms are formed, because a product and its subtract do not fit one
  // clock after placement. A product is at most 511 by 2048 or 1024 by 1022, within 2^20, so it is
  // registered one bit narrower than a term.
  logic signed [PRODUCT_WIDTH-1:0] product_common[LANES];
  logic signed [PRODUCT_WIDTH-1:0] product_i[LANES];
  logic signed [PRODUCT_WIDTH-1:0] product_q[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_common[lane] = PRODUCT_WIDTH'(gain_i[lane] * tap_sum_q[lane]);
      product_i[lane] = PRODUCT_WIDTH'(tap_q[lane].q * gain_sum[lane]);
      product_q[lane] = PRODUCT_WIDTH'(tap_q[lane].i * gain_difference[lane]);
    end
  end

  logic signed [STORED_WIDTH-1:0] product_common_q[LANES];
  logic signed [STORED_WIDTH-1:0] product_i_q[LANES];
  logic signed [STORED_WIDTH-1:0] product_q_q[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_common_q[lane] <= STORED_WIDTH'(product_common[lane]);
      product_i_q[lane] <= STORED_WIDTH'(product_i[lane]);
      product_q_q[lane] <= STORED_WIDTH'(product_q[lane]);
    end
  end

  // The gains have no reset, so in a netlist simulation an idle generator multiplies its zero
  // tap by an unknown gain until its first pulse. The terms are forced to zero outside a pulse to
  // keep that unknown out of the pulse sum.
  logic term_active;
  logic signed [PRODUCT_WIDTH-1:0] difference_i[LANES];
  logic signed [PRODUCT_WIDTH-1:0] difference_q[LANES];

  assign term_active = step_pipe[STEP_STAGES-1];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      difference_i[lane] = PRODUCT_WIDTH'(product_i_q[lane]) - PRODUCT_WIDTH'(product_common_q[lane]);
      difference_q[lane] = -PRODUCT_WIDTH'(product_common_q[lane]) - PRODUCT_WIDTH'(product_q_q[lane]);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_i[lane] <= term_active ? difference_i[lane] : '0;
      term_q[lane] <= term_active ? difference_q[lane] : '0;
    end
  end

endmodule
