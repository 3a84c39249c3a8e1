module hmp_cfr_peak
  import hmp_pkg::*;
#(
    parameter int unsigned NUM_CPG = 4
) (
    input logic clk,
    input logic rst_n,
    hmp_iq_if.sink in,
    hmp_cfr_cfg_if.peak cfg,
    hmp_cfr_pulse_if.peak pulse
);

  localparam int unsigned POWER_BITS = 2 * SAMPLE_WIDTH;
  localparam int unsigned SQUARE_ROWS = SAMPLE_WIDTH + 1;
  localparam int unsigned POWER_ROWS = 2 * SQUARE_ROWS;
  localparam int unsigned COMPARE_BITS = POWER_BITS + 2;
  localparam int unsigned BUSY_WIDTH = 8;
  localparam logic [BUSY_WIDTH-1:0] BUSY_CLOCKS = BUSY_WIDTH'(CPG_BUSY_CLOCKS);
  localparam logic [THRESH_WIDTH-1:0] THRESH_OFF = '1;

  typedef iq_t [LANES-1:0] pair_t;
  typedef logic [POWER_BITS-1:0] power_t;

  // Rows of a square, c^2 folded for a magnitude c and 2c + 1 when the value is the ones'
  // complement of a negative sample, (c + 1)^2 = c^2 + 2c + 1. The rows are never negative,
  // so the sum and carry words of their tree add to the square without a wrap.
  function automatic void square_rows(logic [SAMPLE_WIDTH-1:0] magnitude, logic complement,
                                      output power_t rows[SQUARE_ROWS]);
    for (int row = 0; row < SAMPLE_WIDTH; row++) begin
      rows[row] = '0;
      rows[row][2*row] = magnitude[row];
      for (int column = row + 1; column < SAMPLE_WIDTH; column++) begin
        rows[row][row+column+1] = magnitude[row] & magnitude[column];
      end
    end
    rows[SAMPLE_WIDTH] = complement ? POWER_BITS'({magnitude, 1'b1}) : '0;
  endfunction

  function automatic logic [SAMPLE_WIDTH-1:0] folded(sample_t value);
    return value ^ {SAMPLE_WIDTH{value[SAMPLE_WIDTH-1]}};
  endfunction

  // value > sum + carry, from the sign of their difference
  function automatic logic exceeds(power_t value, power_t sum, power_t carry);
    logic [COMPARE_BITS-1:0] difference;
    difference = COMPARE_BITS'(sum) + COMPARE_BITS'(carry) - COMPARE_BITS'(value);
    return difference[COMPARE_BITS-1];
  endfunction

  // input register
  logic  valid_0;
  logic  marked;
  pair_t data_0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
      marked  <= 1'b0;
    end else begin
      valid_0 <= in.valid;
      marked  <= in.valid & in.mark;
    end
  end

  always_ff @(posedge clk) begin
    data_0 <= in.data;
  end

  // threshold in force, switched at the marker
  logic [THRESH_WIDTH-1:0] thresh_active;
  logic [THRESH_WIDTH-1:0] thresh_marked;
  assign thresh_marked = (cfg.enable && pulse.table_ready) ? cfg.thresh : THRESH_OFF;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      thresh_active <= THRESH_OFF;
    end else if (marked) begin
      thresh_active <= thresh_marked;
    end
  end

  // Input powers, in carry-save form in the first clock and added in the second. The squares
  // are taken of the raw input and not zeroed behind the valid, to keep the valid off the
  // squarer path. Every use of a power is qualified by its own valid.
  logic valid_1;
  logic mark_1;
  pair_t data_1;
  logic [THRESH_WIDTH-1:0] thresh_1;
  power_t [LANES-1:0] power_sum_1;
  power_t [LANES-1:0] power_carry_1;
  power_t [LANES-1:0] power_1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_power
    power_t rows  [POWER_ROWS];
    power_t sum;
    power_t carry;

    always_comb begin
      power_t i_rows[SQUARE_ROWS];
      power_t q_rows[SQUARE_ROWS];
      square_rows(folded(data_0[lane].i), data_0[lane].i[SAMPLE_WIDTH-1], i_rows);
      square_rows(folded(data_0[lane].q), data_0[lane].q[SAMPLE_WIDTH-1], q_rows);
      for (int row = 0; row < SQUARE_ROWS; row++) begin
        rows[2*row]   = i_rows[row];
        rows[2*row+1] = q_rows[row];
      end
    end

    hmp_dpd_csa #(
        .WIDTH(POWER_BITS),
        .TERMS(POWER_ROWS)
    ) u_csa (
        .terms(rows),
        .sum  (sum),
        .carry(carry)
    );

    always_ff @(posedge clk) begin
      power_sum_1[lane]   <= sum;
      power_carry_1[lane] <= carry;
    end

    assign power_1[lane] = power_sum_1[lane] + power_carry_1[lane];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1  <= 1'b0;
      mark_1   <= 1'b0;
      thresh_1 <= THRESH_OFF;
    end else begin
      valid_1  <= valid_0;
      mark_1   <= marked;
      thresh_1 <= marked ? thresh_marked : thresh_active;
    end
  end

  always_ff @(posedge clk) begin
    data_1 <= valid_0 ? data_0 : '0;
  end

  // qualification, with the next pair one stage behind and the threshold square in
  // carry-save form
  logic valid_2;
  logic mark_2;
  pair_t data_2;
  logic [THRESH_WIDTH-1:0] thresh_2;
  power_t limit_sum_2;
  power_t limit_carry_2;
  power_t [LANES-1:0] power_2;
  power_t power_previous;
  power_t next_sum;
  power_t next_carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
      mark_2 <= 1'b0;
      power_previous <= '0;
    end else begin
      valid_2 <= valid_1;
      mark_2 <= mark_1;
      power_previous <= valid_2 ? power_2[LANES-1] : '0;
    end
  end

  power_t limit_rows[SQUARE_ROWS];
  power_t limit_sum_next;
  power_t limit_carry_next;

  always_comb begin
    square_rows(thresh_1, 1'b0, limit_rows);
  end

  hmp_dpd_csa #(
      .WIDTH(POWER_BITS),
      .TERMS(SQUARE_ROWS)
  ) u_limit_csa (
      .terms(limit_rows),
      .sum  (limit_sum_next),
      .carry(limit_carry_next)
  );

  always_ff @(posedge clk) begin
    data_2 <= data_1;
    thresh_2 <= thresh_1;
    limit_sum_2 <= limit_sum_next;
    limit_carry_2 <= limit_carry_next;
    power_2 <= power_1;
  end

  assign next_sum   = valid_1 ? power_sum_1[0] : '0;
  assign next_carry = valid_1 ? power_carry_1[0] : '0;

  logic peak_even;
  logic peak_odd;

  assign peak_even = valid_2 && exceeds(
      power_2[0], limit_sum_2, limit_carry_2
  ) && (power_2[0] >= power_previous) && (power_2[0] > power_2[1]);
  assign peak_odd = valid_2 && exceeds(
      power_2[1], limit_sum_2, limit_carry_2
  ) && (power_2[1] >= power_2[0]) && exceeds(
      power_2[1], next_sum, next_carry
  );

  // scale unit input
  logic valid_3;
  logic mark_3;
  logic peak_3;
  logic odd_3;
  iq_t other_3;
  iq_t sample_3;
  power_t power_3;
  logic [THRESH_WIDTH-1:0] thresh_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
      mark_3  <= 1'b0;
      peak_3  <= 1'b0;
      odd_3   <= 1'b0;
    end else begin
      valid_3 <= valid_2;
      mark_3  <= mark_2;
      peak_3  <= peak_even | peak_odd;
      odd_3   <= peak_odd;
    end
  end

  always_ff @(posedge clk) begin
    other_3  <= peak_odd ? data_2[0] : data_2[1];
    sample_3 <= peak_odd ? data_2[1] : data_2[0];
    power_3  <= peak_odd ? power_2[1] : power_2[0];
    thresh_3 <= thresh_2;
  end

  localparam int unsigned TAG_WIDTH = 3;
  localparam int unsigned PAYLOAD_WIDTH = $bits(iq_t);

  logic early_peak;
  logic early_valid;
  logic early_mark;
  logic early_odd;
  logic scaled_valid;
  logic scaled_mark;
  logic scaled_odd;
  iq_t  scaled_sample;
  iq_t  scaled_clip;
  iq_t  scaled_other;

  hmp_cfr_scale #(
      .TAG_WIDTH(TAG_WIDTH),
      .PAYLOAD_WIDTH(PAYLOAD_WIDTH)
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .in_peak(peak_3),
      .in_sample(sample_3),
      .in_power(power_3),
      .in_thresh(thresh_3),
      .in_tag({valid_3, mark_3, odd_3}),
      .in_payload(other_3),
      .early_peak(early_peak),
      .early_tag({early_valid, early_mark, early_odd}),
      .out_sample(scaled_sample),
      .out_clip(scaled_clip),
      .out_tag({scaled_valid, scaled_mark, scaled_odd}),
      .out_payload(scaled_other)
  );

  // Allocation to the lowest-numbered free generator, one clock before the peak leaves the scale unit, so
  // the pulse starts a clock ahead of its pair. The count starts in the clock after the grant, so a
  // generator given pair j is busy through its retire pair j + 128 and free again for pair j + 129.
  // The free flags are registered beside the counts, so the search starts from a register.
  logic [BUSY_WIDTH-1:0] busy_count[NUM_CPG];
  logic [NUM_CPG-1:0] free;
  logic [NUM_CPG-1:0] grant;
  logic overflow;

  function automatic logic [NUM_CPG-1:0] lowest_one(logic [NUM_CPG-1:0] flags);
    logic found;
    found = 1'b0;
    for (int index = 0; index < NUM_CPG; index++) begin
      lowest_one[index] = flags[index] & ~found;
      found = found | flags[index];
    end
  endfunction

  assign grant = early_peak ? lowest_one(free) : '0;
  assign overflow = early_peak && (free == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NUM_CPG; index++) begin
        busy_count[index] <= '0;
      end
      free <= '1;
    end else begin
      for (int unsigned index = 0; index < NUM_CPG; index++) begin
        if (grant[index]) begin
          busy_count[index] <= BUSY_CLOCKS;
        end else if (busy_count[index] != '0) begin
          busy_count[index] <= busy_count[index] - 1'b1;
        end
        free[index] <= !grant[index] && (busy_count[index][BUSY_WIDTH-1:1] == '0);
      end
    end
  end

  // pulse start and hard clip, one clock ahead of the pair
  logic clipped;

  assign cfg.clip = clipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse.valid <= 1'b0;
      pulse.mark <= 1'b0;
      pulse.start <= '0;
      pulse.odd <= 1'b0;
      pulse.start_mark <= 1'b0;
      clipped <= 1'b0;
    end else begin
      pulse.valid <= scaled_valid;
      pulse.mark <= scaled_mark;
      pulse.start <= grant;
      pulse.odd <= early_odd;
      pulse.start_mark <= early_valid & early_mark;
      clipped <= overflow;
    end
  end

  always_ff @(posedge clk) begin
    pulse.amplitude.i <= scaled_sample.i - scaled_clip.i;
    pulse.amplitude.q <= scaled_sample.q - scaled_clip.q;
    pulse.data[scaled_odd] <= clipped ? scaled_clip : scaled_sample;
    pulse.data[!scaled_odd] <= scaled_other;
  end

endmodule
