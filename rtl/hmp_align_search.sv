module hmp_align_search
  import hmp_pkg::*;
#(
    parameter int unsigned LAG_WIDTH   = 8,
    parameter int unsigned PASS_WIDTH  = 4,
    parameter int unsigned ENV_WIDTH   = 12,
    parameter int unsigned CORR_WIDTH  = 35,
    parameter int unsigned WINDOW_ENVS = 10
) (
    input logic clk,
    input logic rst_n,

    input logic searching,
    input logic scanning,
    input logic [PASS_WIDTH-1:0] pass,
    input logic [2:0] slot,

    input logic obs_arrive,
    input logic ref_arrive,
    input logic [CAP_DATA_WIDTH-1:0] obs_data,
    input logic [CAP_DATA_WIDTH-1:0] ref_data,
    input logic signed [MAC_LANES-1:0][ACC_WIDTH-1:0] acc_re,
    input logic signed [MAC_LANES-1:0][ACC_WIDTH-1:0] acc_im,

    output logic [ENV_WIDTH-1:0] envelopes[WINDOW_ENVS],
    output logic [ENV_WIDTH-1:0] ref_envelopes[2],

    output logic signed [LAG_WIDTH-1:0] delay,
    output logic [CORR_WIDTH-1:0] best_value,
    output logic [CORR_WIDTH-1:0] left_value,
    output logic [CORR_WIDTH-1:0] right_value
);

  localparam int unsigned LAGS_PER_PASS = 2 * MAC_LANES;

  typedef logic signed [LAG_WIDTH-1:0] lag_t;

  localparam lag_t MAX_LAG = lag_t'(ALIGN_MAX_LAG);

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

  // the observation has 14-bit samples, so its measure keeps two more low bits
  logic [SAMPLE_WIDTH-1:0] obs_measure[2];
  logic [SAMPLE_WIDTH-1:0] ref_measure[2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      obs_measure[k] = measure(widen(obs_data[IQ_WIDTH*k+:OBS_WIDTH]),
                               widen(obs_data[IQ_WIDTH*k+SAMPLE_WIDTH+:OBS_WIDTH]));
      ref_measure[k] = measure(ref_data[IQ_WIDTH*k+:SAMPLE_WIDTH],
                               ref_data[IQ_WIDTH*k+SAMPLE_WIDTH+:SAMPLE_WIDTH]);
    end
  end

  logic unused_measure;
  assign unused_measure = ^{obs_measure[0][SAMPLE_WIDTH-1:ENV_WIDTH+2], obs_measure[0][1:0],
                            obs_measure[1][SAMPLE_WIDTH-1:ENV_WIDTH+2], obs_measure[1][1:0],
                            ref_measure[0][3:0], ref_measure[1][3:0]};

  // search window
  logic window_clk;
  logic reference_clk;

  hmp_clock_gate u_window_gate (
      .clk(clk),
      .enable(searching && obs_arrive),
      .gated_clk(window_clk)
  );

  hmp_clock_gate u_reference_gate (
      .clk(clk),
      .enable(ref_arrive),
      .gated_clk(reference_clk)
  );

  always_ff @(posedge window_clk) begin
    for (int k = 0; k < WINDOW_ENVS - 2; k++) begin
      envelopes[k] <= envelopes[k+2];
    end
    for (int k = 0; k < 2; k++) begin
      envelopes[WINDOW_ENVS-2+k] <= obs_measure[k][ENV_WIDTH+1:2];
    end
  end

  always_ff @(posedge reference_clk) begin
    for (int k = 0; k < 2; k++) begin
      ref_envelopes[k] <= ref_measure[k][ENV_WIDTH+3:4];
    end
  end

  // correlation scan, lags in increasing order, the first maximum wins
  lag_t scan_lag;
  logic scan_take;
  logic scan_better;
  logic [CORR_WIDTH-1:0] scan_value;
  logic [CORR_WIDTH-1:0] previous_value;
  logic want_right;
  logic scan_clk;

  assign scan_lag = LAG_WIDTH'(LAGS_PER_PASS * pass) - LAG_WIDTH'(ALIGN_MAX_LAG) + LAG_WIDTH'(slot);
  assign scan_value = slot[0] ? acc_im[slot[2:1]][CORR_WIDTH-1:0] : acc_re[slot[2:1]][CORR_WIDTH-1:0];
  assign scan_take = scanning && scan_lag <= MAX_LAG;
  assign scan_better = scan_lag == -MAX_LAG || scan_value > best_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay <= '0;
      want_right <= 1'b0;
    end else if (scan_take) begin
      if (scan_better) begin
        delay <= scan_lag;
        want_right <= 1'b1;
      end else begin
        want_right <= 1'b0;
      end
    end
  end

  hmp_clock_gate u_scan_gate (
      .clk(clk),
      .enable(scan_take),
      .gated_clk(scan_clk)
  );

  always_ff @(posedge scan_clk) begin
    previous_value <= scan_value;
    if (scan_better) begin
      best_value <= scan_value;
      left_value <= previous_value;
    end else if (want_right) begin
      right_value <= scan_value;
    end
  end

endmodule
