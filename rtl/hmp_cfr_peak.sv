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
  localparam int unsigned BUSY_WIDTH = 8;
  localparam logic [BUSY_WIDTH-1:0] BUSY_CLOCKS = BUSY_WIDTH'(CPG_BUSY_CLOCKS);
  localparam logic [THRESH_WIDTH-1:0] THRESH_OFF = '1;

  typedef iq_t [LANES-1:0] pair_t;
  typedef logic [POWER_BITS-1:0] power_t;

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

  // Input powers. The squares are taken of the raw input and not zeroed behind the valid, to keep the
  // valid off the squarer path. Every use of a power is qualified by its own valid.
  logic valid_1;
  logic mark_1;
  pair_t data_1;
  logic [THRESH_WIDTH-1:0] thresh_1;
  power_t [LANES-1:0] power_in;
  power_t [LANES-1:0] power_1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_in[lane] = fold_square(sample_magnitude(data_0[lane].i)) +
          fold_square(sample_magnitude(data_0[lane].q));
    end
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
    data_1  <= valid_0 ? data_0 : '0;
    power_1 <= power_in;
  end

  // qualification, with the next pair one stage behind
  logic valid_2;
  logic mark_2;
  pair_t data_2;
  logic [THRESH_WIDTH-1:0] thresh_2;
  power_t limit_2;
  power_t [LANES-1:0] power_2;
  power_t power_previous;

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

  always_ff @(posedge clk) begin
    data_2   <= data_1;
    thresh_2 <= thresh_1;
    limit_2  <= fold_square(thresh_1);
    power_2  <= power_1;
  end

  logic peak_even;
  logic peak_odd;

  assign peak_even = valid_2 && (power_2[0] > limit_2) && (power_2[0] >= power_previous) && (power_2[0] > power_2[1]);
  assign peak_odd = valid_2 && (power_2[1] > limit_2) && (power_2[1] >= power_2[0]) &&
      (power_2[1] > (valid_1 ? power_1[0] : '0));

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
