package hmp_pkg;

  // sample formats
  localparam int unsigned SAMPLE_WIDTH = 16;
  localparam int unsigned IQ_WIDTH = 2 * SAMPLE_WIDTH;
  localparam int unsigned OBS_WIDTH = 14;
  localparam int unsigned OBS_IQ_WIDTH = 2 * OBS_WIDTH;
  localparam int unsigned LANES = 2;
  localparam int unsigned INTERP_FACTOR = 5;
  localparam int unsigned CADENCE = 5;
  localparam int unsigned ACT_LATENCY = 14;

  // fixed-point scales
  localparam int unsigned GAIN_FRAC = 14;
  localparam int unsigned LUT_WIDTH = 14;
  localparam int unsigned LUT_FRAC = 12;
  localparam int unsigned LUT_MIN_FRACTION_BITS = 4;
  // margin of the adaptation build's hold point above the capture peak, in eighths of the peak
  localparam int unsigned LUT_HOLD_MARGIN_EIGHTHS = 2;
  localparam int unsigned TRIG_FRAC = 15;
  localparam int unsigned COEF_WIDTH = 18;
  localparam int unsigned COEF_FRAC = 17;
  localparam int unsigned PULSE_FRAC = 15;
  localparam int unsigned UNITY_GAIN = 1 << GAIN_FRAC;

  // nco
  localparam int unsigned PHASE_WIDTH = 32;
  localparam int unsigned SINE_INDEX_WIDTH = 10;

  // cfr
  localparam int unsigned PULSE_TAPS = 255;
  localparam int unsigned PULSE_CENTER = 127;
  localparam int unsigned PULSE_WORDS = 128;
  localparam int unsigned CPG_BUSY_CLOCKS = 128;
  localparam int unsigned PULSE_TAP_WIDTH = 11;
  localparam int unsigned PULSE_AMPLITUDE_WIDTH = 9;
  localparam int unsigned THRESH_WIDTH = 16;
  localparam int unsigned CFR_STAGES = 2;

  // guard
  localparam int unsigned HIST_BINS = 32;
  localparam int unsigned HIST_COUNT_WIDTH = 24;
  localparam int unsigned POWER_WIDTH = 31;

  // adaptation
  localparam int unsigned COEF_PER_BRANCH = 4;
  localparam int unsigned MAX_MEM_DEPTH = 4;
  localparam int unsigned MAX_BRANCHES = 2 * MAX_MEM_DEPTH;
  localparam int unsigned MAX_COEFS = COEF_PER_BRANCH * MAX_BRANCHES;
  localparam int unsigned VEC_WIDTH = 32;
  localparam int unsigned VEC_FRAC = 24;
  localparam int unsigned BASIS_WIDTH = 20;
  localparam int unsigned MAC_LANES = 4;
  localparam int unsigned MAC_WIDTH = 18;
  localparam int unsigned ACC_WIDTH = 48;
  localparam int unsigned RAM_READ_LATENCY = 2;
  localparam int unsigned CAP_DATA_WIDTH = LANES * IQ_WIDTH;
  localparam int unsigned CAP_ADDR_WIDTH = 11;
  // The array takes BASIS_WIDTH operands and clients sign-extend their MAC_WIDTH operands. A Gram
  // word of exponent e sums its products rounded by GRAM_ROUND_SHIFT - e, and a cross-vector word
  // sums them exactly, so no sum of a capture leaves the 48-bit accumulators.
  localparam int unsigned ARRAY_WIDTH = BASIS_WIDTH;
  localparam int unsigned ARRAY_ACC_WIDTH = ACC_WIDTH;
  localparam int unsigned GRAM_ROUND_SHIFT = 4;
  localparam int unsigned CROSS_ROUND_SHIFT = 2;
  localparam int unsigned HEADROOM_WIDTH = 3;
  localparam int unsigned EXPONENT_WIDTH = 3;
  localparam int unsigned GRAM_WORDS = 1024;
  localparam int unsigned GRAM_ADDR_WIDTH = 10;
  localparam int unsigned GRAM_DATA_WIDTH = 96;
  localparam int unsigned ALIGN_MAX_LAG = 64;
  localparam int unsigned OBS_DELAY_WIDTH = 12;
  localparam int unsigned SETTLE_WIDTH = 20;
  localparam int unsigned GAIN_BOUND_WIDTH = 18;
  localparam int unsigned OBS_POWER_WIDTH = 28;
  localparam int unsigned PRESCALE_WIDTH = 4;
  localparam int unsigned POWERS = 5;
  localparam int unsigned MU_FRAC = 15;
  localparam int unsigned MAC_LATENCY = 4;
  localparam int unsigned GRAM_VEC_BASE = 560;
  localparam int unsigned VEC_CUR = 0;
  localparam int unsigned VEC_NEW = 1;
  localparam int unsigned VEC_LS = 2;

  typedef enum logic [2:0] {
    PHASE_IDLE = 3'd0,
    PHASE_WAIT = 3'd1,
    PHASE_CAPTURE = 3'd2,
    PHASE_ALIGN = 3'd3,
    PHASE_ACCUM = 3'd4,
    PHASE_SOLVE = 3'd5,
    PHASE_BUILD = 3'd6,
    PHASE_SWAP = 3'd7
  } phase_e;

  // operations of the shared arithmetic array
  typedef enum logic [1:0] {
    MAC_MUL = 2'd0,
    MAC_MUL_CONJ = 2'd1,
    MAC_CORR = 2'd2
  } mac_op_e;

  // counters and timestamps
  localparam int unsigned COUNT_WIDTH = 32;
  localparam int unsigned STAMP_WIDTH = 32;

  // apb
  localparam int unsigned APB_ADDR_WIDTH = 16;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned WIN_ADDR_WIDTH = 14;

  // register byte offsets
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PARAMS = 16'h0004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CTRL = 16'h0008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS = 16'h000C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SAMPLE_COUNT = 16'h0018;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_COMMIT_TS = 16'h001C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SWAP_TS = 16'h0020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAPTURE_TS = 16'h0024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_UNDERFLOW0 = 16'h0028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_UNDERFLOW1 = 16'h002C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RESTART_COUNT = 16'h0030;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAR_ENABLE = 16'h0040;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAR0_FREQ = 16'h0044;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAR1_FREQ = 16'h0048;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAR0_GAIN = 16'h004C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAR1_GAIN = 16'h0050;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_CFR_CTRL = 16'h0060;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CFR1_THRESH = 16'h0064;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CFR2_THRESH = 16'h0068;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CFR1_CLIP_COUNT = 16'h006C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CFR2_CLIP_COUNT = 16'h0070;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_DPD_CTRL = 16'h0080;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DPD_GOUT = 16'h0084;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DPD_STATUS = 16'h0088;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DAC_SAT_COUNT = 16'h008C;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_ADAPT_STATUS = 16'h00A0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_OBS_DELAY = 16'h00A4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SETTLE = 16'h00A8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RESTART_LIMIT = 16'h00AC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SOLVE_CTRL = 16'h00B0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_GAIN_BOUND = 16'h00B4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_OBS_CTRL = 16'h00B8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SAT_LIMIT = 16'h00BC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SILENT_LIMIT = 16'h00C0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAPTURE_POWER = 16'h00C4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAPTURE_PEAK = 16'h00C8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAPTURE_SAT = 16'h00CC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ALIGN_DELAY = 16'h00D0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ALIGN_GAIN = 16'h00D4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ALIGN_RANGE = 16'h00D8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PRESCALE = 16'h00DC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CYCLES_WAIT = 16'h00E0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CYCLES_CAPTURE = 16'h00E4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CYCLES_ALIGN = 16'h00E8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CYCLES_ACCUM = 16'h00EC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CYCLES_SOLVE = 16'h00F0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CYCLES_BUILD = 16'h00F4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CYCLES_ITER = 16'h00F8;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_GUARD_CTRL = 16'h0100;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_GUARD_POWER_LIMIT = 16'h0104;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_GUARD_PEAK_LIMIT = 16'h0108;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_GUARD_PEAK_COUNT = 16'h010C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_GUARD_RAMP_STEP = 16'h0110;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_GUARD_STATUS = 16'h0114;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_GUARD_TRIP_COUNT = 16'h0118;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_HIST_CTRL = 16'h0120;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_HIST_LEN = 16'h0124;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_HIST_STATUS = 16'h0128;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_HIST_TS = 16'h012C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_HIST_BIN0 = 16'h0180;

  // ram windows
  localparam logic [APB_ADDR_WIDTH-1:0] WIN_LUT_BASE = 16'h1000;
  localparam logic [APB_ADDR_WIDTH-1:0] WIN_PULSE1_BASE = 16'h2000;
  localparam logic [APB_ADDR_WIDTH-1:0] WIN_PULSE2_BASE = 16'h2400;
  localparam logic [APB_ADDR_WIDTH-1:0] WIN_COEF_BASE = 16'h3000;
  localparam logic [APB_ADDR_WIDTH-1:0] WIN_REF_CAPTURE_BASE = 16'h4000;
  localparam logic [APB_ADDR_WIDTH-1:0] WIN_OBS_CAPTURE_BASE = 16'h8000;
  localparam logic [APB_ADDR_WIDTH-1:0] WIN_GRAM_BASE = 16'hC000;

  // register fields
  localparam int unsigned CTRL_COMMIT_BIT = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS_BIT = 1;

  localparam int unsigned DPD_ENABLE_BIT = 0;
  localparam int unsigned DPD_LUT_SWAP_BIT = 1;
  localparam int unsigned DPD_BUILD_BIT = 2;
  localparam int unsigned DPD_ADAPT_BIT = 3;
  localparam int unsigned DPD_ABORT_BIT = 4;
  localparam int unsigned HIST_SRC_BIT = 8;

  localparam int unsigned GUARD_ENABLE_BIT = 0;
  localparam int unsigned GUARD_MUTE_BIT = 1;
  localparam int unsigned GUARD_RELEASE_BIT = 2;
  localparam int unsigned GUARD_HIST_START_BIT = 4;

  // interrupt bits
  typedef enum int unsigned {
    IRQ_COMMIT_DONE = 0,
    IRQ_UNDERFLOW = 1,
    IRQ_CFR_CLIP = 2,
    IRQ_DAC_SAT = 3,
    IRQ_GUARD_TRIP = 4,
    IRQ_HIST_DONE = 5,
    IRQ_TABLE_ERR = 6,
    IRQ_SWAP_DONE = 7,
    IRQ_ADAPT_DONE = 8,
    IRQ_ADAPT_REJECT = 9
  } irq_bit_e;
  localparam int unsigned IRQ_COUNT = 10;

  // reject reasons of the adaptation path
  typedef enum logic [3:0] {
    REJECT_NONE = 4'd0,
    REJECT_SATURATED = 4'd1,
    REJECT_SILENT = 4'd2,
    REJECT_RESTART_LIMIT = 4'd3,
    REJECT_ALIGN_RANGE = 4'd4,
    REJECT_PIVOT = 4'd5,
    REJECT_GAIN_BOUND = 4'd6,
    REJECT_GUARD = 4'd7,
    REJECT_ABORTED = 4'd8,
    REJECT_LUT_OVERFLOW = 4'd9,
    REJECT_COEF_RANGE = 4'd10
  } reject_e;

  localparam logic [31:0] ID_VALUE = 32'h484D_5031;

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_t;

  typedef struct packed {
    sample_t q;
    sample_t i;
  } iq_t;

  // interpolation fraction, max(4, s - 6) bits for the grid step 2^s
  function automatic int unsigned lut_fraction_bits(int unsigned entries);
    int unsigned step_log2;
    step_log2 = SAMPLE_WIDTH - 1 - $clog2(entries);
    return (step_log2 > LUT_MIN_FRACTION_BITS + 6) ? step_log2 - 6 : LUT_MIN_FRACTION_BITS;
  endfunction

  function automatic int unsigned log2_ceil(int unsigned value);
    int unsigned bits = 0;
    while ((1 << bits) < value) begin
      bits++;
    end
    return bits;
  endfunction

  // round half up, then an arithmetic shift
  function automatic logic signed [63:0] round_shift(logic signed [63:0] value, int unsigned shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  // symmetric saturation to a 16-bit sample
  function automatic sample_t saturate(logic signed [63:0] value);
    if (value > 64'sd32767) begin
      return 16'sd32767;
    end
    if (value < -64'sd32767) begin
      return -16'sd32767;
    end
    return value[SAMPLE_WIDTH-1:0];
  endfunction

  function automatic logic saturates(logic signed [63:0] value);
    return (value > 64'sd32767) || (value < -64'sd32767);
  endfunction

  // Squares sum the folded partial products, because each cross product a_i a_j occurs twice in a
  // full multiplier. This halves the adder cells of a square.
  function automatic logic [2*SAMPLE_WIDTH-1:0] fold_square(logic [SAMPLE_WIDTH-1:0] magnitude);
    logic [2*SAMPLE_WIDTH-1:0] total;
    total = '0;
    for (int row = 0; row < SAMPLE_WIDTH; row++) begin
      logic [2*SAMPLE_WIDTH-1:0] partial;
      partial = '0;
      partial[2*row] = magnitude[row];
      for (int column = row + 1; column < SAMPLE_WIDTH; column++) begin
        partial[row+column+1] = magnitude[row] & magnitude[column];
      end
      total = total + partial;
    end
    return total;
  endfunction

  function automatic logic [SAMPLE_WIDTH-1:0] sample_magnitude(sample_t value);
    return value[SAMPLE_WIDTH-1] ? SAMPLE_WIDTH'(-value) : SAMPLE_WIDTH'(value);
  endfunction

endpackage
