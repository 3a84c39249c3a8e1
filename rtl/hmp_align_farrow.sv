module hmp_align_farrow
  import hmp_pkg::*;
  import hmp_align_farrow_pkg::*;
#(
    parameter int unsigned CAPTURE_LEN = 4096,
    parameter int unsigned LAG_WIDTH = 8,
    parameter int unsigned POSITION_WIDTH = 14,
    parameter int unsigned TAP_CENTRE = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic fitting,
    input logic tapping,
    input logic filtering,
    input logic last_order,
    input logic signed [LAG_WIDTH-1:0] base,

    // horner results, one tap a cycle
    input logic tap_write,
    input logic [2:0] tap_index,
    input logic signed [FARROW_COEF_WIDTH-1:0] tap_value,

    input logic obs_arrive,
    input logic [CAP_DATA_WIDTH-1:0] obs_data,

    output logic descending,
    output logic phase_skip,
    output logic signed [POSITION_WIDTH-1:0] first_word,

    output logic signed [FARROW_COEF_WIDTH-1:0] taps[FARROW_TAPS],
    output logic shifted,
    output logic hold_valid,
    output logic [3:0] window_count,
    output logic [1:0] window_phase,

    // operands of lane l, tap pair (phase - l) of its own output
    output logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] a_re,
    output logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] a_im,
    output logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] b_re,
    output logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] b_im,
    output logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] c_re,
    output logic signed [MAC_LANES-1:0][MAC_WIDTH-1:0] c_im
);

  localparam int unsigned TAP_PAIRS = FARROW_TAPS / 2;
  localparam int unsigned FILTER_WINDOW = TAP_PAIRS + 1;

  typedef logic signed [POSITION_WIDTH-1:0] position_t;

  // geometry, ascending for a non-negative base so reads stay ahead of writes
  position_t first_sample;

  assign descending = base[LAG_WIDTH-1];
  assign first_sample = descending ?
      position_t'(CAPTURE_LEN - 1 + FARROW_TAPS - TAP_CENTRE - 1) + position_t'(base) :
      position_t'(base) - position_t'(TAP_CENTRE);
  assign phase_skip = descending ? ~first_sample[0] : first_sample[0];
  assign first_word = first_sample >>> 1;

  // taps, reversed by the last horner round for a descending pass
  logic taps_clk;

  hmp_clock_gate u_taps_gate (
      .clk(clk),
      .enable(fitting || tap_write),
      .gated_clk(taps_clk)
  );

  always_ff @(posedge taps_clk) begin
    if (fitting) begin
      for (int k = 0; k < FARROW_TAPS; k++) begin
        taps[k] <= FARROW_COEF[k][FARROW_ORDER-1];
      end
    end else begin
      taps[(last_order&&descending)?3'(FARROW_TAPS-1)-tap_index : tap_index] <= tap_value;
    end
  end

  // window, one element per cycle from alternate reads
  logic window_step;
  logic window_clk;
  logic signed [OBS_WIDTH-1:0] obs_i[2];
  logic signed [OBS_WIDTH-1:0] obs_q[2];
  logic signed [OBS_WIDTH-1:0] window_i[FILTER_WINDOW];
  logic signed [OBS_WIDTH-1:0] window_q[FILTER_WINDOW];
  logic signed [OBS_WIDTH-1:0] hold_i;
  logic signed [OBS_WIDTH-1:0] hold_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      obs_i[k] = obs_data[IQ_WIDTH*k+:OBS_WIDTH];
      obs_q[k] = obs_data[IQ_WIDTH*k+SAMPLE_WIDTH+:OBS_WIDTH];
    end
  end

  assign window_step = filtering && (obs_arrive || hold_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_valid <= 1'b0;
      shifted <= 1'b0;
      window_count <= '0;
      window_phase <= '0;
    end else begin
      shifted <= 1'b0;
      if (tapping) begin
        hold_valid   <= 1'b0;
        window_count <= '0;
        window_phase <= 2'd3;
      end else if (window_step) begin
        hold_valid <= obs_arrive;
        shifted <= 1'b1;
        window_phase <= window_phase + 1'b1;
        if (window_count != 4'd8) begin
          window_count <= window_count + 1'b1;
        end
      end
    end
  end

  hmp_clock_gate u_window_gate (
      .clk(clk),
      .enable(window_step),
      .gated_clk(window_clk)
  );

  always_ff @(posedge window_clk) begin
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

  // lane operands
  logic [1:0] tap_pair[MAC_LANES];
  logic [2:0] tap_this[MAC_LANES];
  logic [2:0] tap_next[MAC_LANES];

  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      tap_pair[lane] = window_phase - 2'(lane);
      tap_this[lane] = 3'(tap_pair[lane]);
      tap_next[lane] = tap_this[lane] + 3'd1;
      a_re[lane] = MAC_WIDTH'(taps[{tap_pair[lane], 1'b0}]);
      a_im[lane] = MAC_WIDTH'(taps[{tap_pair[lane], 1'b1}]);
      b_re[lane] = MAC_WIDTH'(window_i[tap_this[lane]]);
      b_im[lane] = MAC_WIDTH'(window_i[tap_next[lane]]);
      c_re[lane] = MAC_WIDTH'(window_q[tap_this[lane]]);
      c_im[lane] = MAC_WIDTH'(window_q[tap_next[lane]]);
    end
  end

endmodule
