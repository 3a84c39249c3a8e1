module hmp_cfr_gen
  import hmp_pkg::*;
#(
    localparam int unsigned WORD_WIDTH = 2 * IQ_WIDTH,
    localparam int unsigned TABLE_WORDS = 2 * PULSE_WORDS,
    localparam int unsigned TABLE_ADDR_WIDTH = $clog2(TABLE_WORDS),
    localparam int unsigned TERM_WIDTH = 2 * SAMPLE_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // pulse start
    input logic start,
    input logic start_odd,
    input logic start_bank,
    input iq_t  start_amplitude,

    // table access in a clock without a pulse read
    output logic reading,
    input logic access,
    input logic access_write,
    input logic [TABLE_ADDR_WIDTH-1:0] access_addr,
    input logic [WORD_WIDTH-1:0] access_wdata,
    input logic [WORD_WIDTH-1:0] access_mask,
    output logic [WORD_WIDTH-1:0] table_word,

    // negated pulse term per lane
    output logic signed [TERM_WIDTH-1:0] term_i[LANES],
    output logic signed [TERM_WIDTH-1:0] term_q[LANES]
);

  localparam int unsigned INDEX_WIDTH = $clog2(PULSE_WORDS);
  localparam int unsigned SUM_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned PRODUCT_WIDTH = TERM_WIDTH;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_READ,
    STATE_RETIRE
  } state_e;

  state_e state;
  logic [INDEX_WIDTH-1:0] index;
  logic bank;
  logic odd;
  iq_t amplitude;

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

  always_ff @(posedge clk) begin
    if (start) begin
      amplitude <= start_amplitude;
    end
  end

  assign reading = start | (state == STATE_READ);

  // table copy, active and shadow banks
  logic ram_enable;
  logic ram_write;
  logic [TABLE_ADDR_WIDTH-1:0] ram_addr;
  logic [WORD_WIDTH-1:0] ram_rdata;

  assign ram_enable = reading | access;
  assign ram_write  = access & access_write & ~reading;

  always_comb begin
    if (start) begin
      ram_addr = {start_bank, INDEX_WIDTH'(0)};
    end else if (state == STATE_READ) begin
      ram_addr = {bank, index};
    end else begin
      ram_addr = access_addr;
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
      .wdata(access_wdata),
      .wmask(access_mask),
      .rdata(ram_rdata)
  );

  // read flags, aligned with the registered table word
  logic [1:0] word_pipe;
  logic [1:0] first_pipe;
  logic [1:0] step_pipe;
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
      step_pipe  <= {step_pipe[0], reading | (state == STATE_RETIRE)};
      odd_pipe   <= {odd_pipe[0], start ? start_odd : odd};
    end
  end

  always_ff @(posedge clk) begin
    table_word <= ram_rdata;
  end

  // tap selection: word w holds tap 2w - 1 low and tap 2w high
  iq_t word_low;
  iq_t word_high;
  iq_t hold;
  iq_t [LANES-1:0] tap;

  assign word_low  = (word_pipe[1] && !first_pipe[1]) ? table_word[IQ_WIDTH-1:0] : '0;
  assign word_high = word_pipe[1] ? table_word[WORD_WIDTH-1:IQ_WIDTH] : '0;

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

  always_ff @(posedge clk) begin
    hold <= word_high;
  end

  // pre-adders, and the amplitude of the pulse in the multipliers
  logic signed [SAMPLE_WIDTH-1:0] tap_i[LANES];
  logic signed [SUM_WIDTH-1:0] tap_sum[LANES];
  logic signed [SUM_WIDTH-1:0] tap_difference[LANES];
  logic signed [SAMPLE_WIDTH-1:0] gain_i;
  logic signed [SAMPLE_WIDTH-1:0] gain_q;
  logic signed [SUM_WIDTH-1:0] gain_sum;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      tap_i[lane] <= tap[lane].i;
      tap_sum[lane] <= SUM_WIDTH'(tap[lane].i) + SUM_WIDTH'(tap[lane].q);
      tap_difference[lane] <= SUM_WIDTH'(tap[lane].i) - SUM_WIDTH'(tap[lane].q);
    end
    if (first_pipe[1]) begin
      gain_i   <= amplitude.i;
      gain_q   <= amplitude.q;
      gain_sum <= SUM_WIDTH'(amplitude.i) + SUM_WIDTH'(amplitude.q);
    end
  end

  // three products per lane. Every product and difference is kept modulo 2^32, which is exact
  // because the complex product of two 16-bit values fits 32 bits.
  logic signed [PRODUCT_WIDTH-1:0] product_common[LANES];
  logic signed [PRODUCT_WIDTH-1:0] product_i[LANES];
  logic signed [PRODUCT_WIDTH-1:0] product_q[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_common[lane] <= PRODUCT_WIDTH'(tap_i[lane] * gain_sum);
      product_i[lane] <= PRODUCT_WIDTH'(gain_q * tap_sum[lane]);
      product_q[lane] <= PRODUCT_WIDTH'(gain_i * tap_difference[lane]);
    end
  end

  // -(c h): real k3 - k1, imaginary k2 - k1
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      term_i[lane] <= TERM_WIDTH'(product_i[lane]) - TERM_WIDTH'(product_common[lane]);
      term_q[lane] <= TERM_WIDTH'(product_q[lane]) - TERM_WIDTH'(product_common[lane]);
    end
  end

endmodule
