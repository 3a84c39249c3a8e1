module hmp_solve_exponent
  import hmp_pkg::*;
  import hmp_solve_pkg::*;
#(
    parameter int unsigned MEM_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input state_e state,
    input logic start,
    input index_t row,
    input index_t group,
    input logic [GRAM_DATA_WIDTH-1:0] rdata,

    // settings of the run
    input logic [4:0] lambda,
    input logic [2:0] pivot_log2,
    input logic [POWERS-1:0][PRESCALE_WIDTH-1:0] prescale,

    // lengths of the values written
    input logic write_now,
    input track_e result_track,
    input logic [LENGTH_WIDTH-1:0] result_length,

    // pivot test
    input logic signed [WIDE_WIDTH-1:0] pivot,
    input logic [MANT_WIDTH-1:0] reference,
    output logic pivot_bad,
    output logic [EXP_WIDTH-1:0] pivot_exp,

    output logic scanning,
    output shift_t scale_shift,
    output shift_t scale_cross_shift,
    output shift_t output_shift,
    output logic [WINDOW_WIDTH-1:0] forward_window,
    output logic [WINDOW_WIDTH-1:0] back_window
);

  localparam int unsigned N = COEF_PER_BRANCH * 2 * MEM_DEPTH;
  localparam int unsigned SLOT_WIDTH = $clog2(N);
  localparam int unsigned WIDE_LENGTH_WIDTH = 7;
  localparam int signed PIVOT_POINT = 2 * MANT_FRAC;
  localparam int signed OUTPUT_POINT = 38;
  // the read request is registered, so the data follows the request by one more cycle
  localparam int unsigned SCAN_STAGES = RAM_READ_LATENCY + 1;

  // power of r in basis i
  function automatic logic [2:0] power_of(index_t i);
    return (32'(i >> 2) < MEM_DEPTH) ? {1'b0, i[1:0]} : 3'(i[1:0]) + 3'd1;
  endfunction

  function automatic logic [WIDE_LENGTH_WIDTH-1:0] wide_length(logic signed [WIDE_WIDTH-1:0] value);
    logic [WIDE_LENGTH_WIDTH-1:0] length;
    length = 1;
    for (int bit_index = 0; bit_index < WIDE_WIDTH - 1; bit_index++) begin
      if (value[bit_index] != value[WIDE_WIDTH-1]) begin
        length = WIDE_LENGTH_WIDTH'(bit_index + 2);
      end
    end
    return length;
  endfunction

  logic [SCAN_STAGES-1:0] scan_valid_q;
  logic [SCAN_STAGES-1:0] scan_cross_q;
  index_t scan_index_q[SCAN_STAGES];

  logic [EXP_WIDTH-1:0] basis_exp[N];
  logic [LENGTH_WIDTH-1:0] diag_length;
  logic diag_write;
  shift_t cross_exp_q;
  logic [EXP_WIDTH-1:0] row_exp;
  logic [EXP_WIDTH-1:0] group_exp;

  logic [LENGTH_WIDTH-1:0] cross_length_q;
  logic [LENGTH_WIDTH-1:0] zeta_length_q;
  logic [LENGTH_WIDTH-1:0] psi_length_q;
  logic [LENGTH_WIDTH-1:0] solution_length_q;

  // scan reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_valid_q <= '0;
      scan_cross_q <= '0;
    end else begin
      scan_valid_q <= {
        scan_valid_q[SCAN_STAGES-2:0], (state == SCAN_DIAG) || (state == SCAN_CROSS)
      };
      scan_cross_q <= {scan_cross_q[SCAN_STAGES-2:0], state == SCAN_CROSS};
    end
    scan_index_q[0] <= group;
    for (int stage = 1; stage < SCAN_STAGES; stage++) begin
      scan_index_q[stage] <= scan_index_q[stage-1];
    end
  end

  assign scanning = |scan_valid_q;

  // cross exponent, large enough to bring every scaled cross entry below one
  always_ff @(posedge clk) begin
    logic [LENGTH_WIDTH-1:0] re_length;
    logic [LENGTH_WIDTH-1:0] im_length;
    shift_t candidate;
    logic [SLOT_WIDTH-1:0] index;
    re_length = diag_length;
    im_length = length_of(rdata[FIELD_WIDTH+:FIELD_WIDTH]);
    index = SLOT_WIDTH'(scan_index_q[SCAN_STAGES-1]);
    candidate = SHIFT_WIDTH'((re_length > im_length) ? re_length : im_length) - 8'sd1 -
        SHIFT_WIDTH'(basis_exp[index]);
    if ((state == IDLE) && start) begin
      cross_exp_q <= -SHIFT_WIDTH'(FIELD_WIDTH);
    end
    if (scan_valid_q[SCAN_STAGES-1] && scan_cross_q[SCAN_STAGES-1] &&
        (candidate > cross_exp_q)) begin
      cross_exp_q <= candidate;
    end
  end

  // Basis exponent t = ceil((L + 1) / 2) from the leading one L of the diagonal. Each is
  // written once a run, so each has a gated clock of its own.
  assign diag_length = length_of(rdata[0+:FIELD_WIDTH]);
  assign diag_write  = scan_valid_q[SCAN_STAGES-1] && !scan_cross_q[SCAN_STAGES-1];

  for (genvar basis = 0; basis < N; basis++) begin : g_basis_exp
    logic exp_clk;
    logic [EXP_WIDTH-1:0] exponent_q;

    hmp_clock_gate u_exp_gate (
        .clk(clk),
        .enable(diag_write && (scan_index_q[SCAN_STAGES-1] == index_t'(basis))),
        .gated_clk(exp_clk)
    );

    always_ff @(posedge exp_clk) begin
      exponent_q <= EXP_WIDTH'(diag_length >> 1);
    end

    assign basis_exp[basis] = exponent_q;
  end

  // shifts of the scale and output passes
  assign row_exp = basis_exp[SLOT_WIDTH'(row)];
  assign group_exp = basis_exp[SLOT_WIDTH'(group)];
  assign scale_shift = SHIFT_WIDTH'(row_exp) + SHIFT_WIDTH'(group_exp);
  assign scale_cross_shift = SHIFT_WIDTH'(group_exp) + cross_exp_q;
  assign output_shift = SHIFT_WIDTH'(OUTPUT_POINT) - cross_exp_q + SHIFT_WIDTH'(group_exp) -
      SHIFT_WIDTH'(prescale[power_of(
      group
  )]);

  // largest lengths written per vector, for the block windows
  always_ff @(posedge clk) begin
    if (state == IDLE) begin
      cross_length_q <= 1;
      zeta_length_q <= 1;
      psi_length_q <= 1;
      solution_length_q <= 1;
    end else if (write_now) begin
      case (result_track)
        TRACK_CROSS: if (result_length > cross_length_q) cross_length_q <= result_length;
        TRACK_ZETA: if (result_length > zeta_length_q) zeta_length_q <= result_length;
        TRACK_PSI: if (result_length > psi_length_q) psi_length_q <= result_length;
        TRACK_SOLUTION: if (result_length > solution_length_q) solution_length_q <= result_length;
        default: ;
      endcase
    end
  end

  assign forward_window = window_of(
      (psi_length_q > cross_length_q) ? psi_length_q : cross_length_q
  );
  assign back_window = window_of(
      (solution_length_q > zeta_length_q) ? solution_length_q : zeta_length_q
  );

  // Pivot test and row exponent. The pivot has 60 fractional bits, so a leading one at
  // bit P gives e = ceil((61 - P) / 2) and a scaled pivot d 2^(2e) in [1, 4). Both are
  // registered from the held pivot, because the threshold shift and compare cannot also
  // drive the sequencer and the Gram port in one clock. The pivot is written at least one
  // clock before the CHECK state, so the registered test is current there.
  always_ff @(posedge clk) begin
    logic [WIDE_LENGTH_WIDTH-1:0] length;
    shift_t threshold_exp;
    logic signed [WIDE_WIDTH-1:0] threshold;
    length = wide_length(pivot);
    threshold_exp = SHIFT_WIDTH'(MANT_FRAC) + SHIFT_WIDTH'(pivot_log2) - SHIFT_WIDTH'(lambda);
    threshold = (threshold_exp >= 0) ?
        WIDE_WIDTH'(signed'(reference)) <<< threshold_exp : WIDE_WIDTH'(signed'(reference)) >>> 1;
    pivot_exp <= (length >= WIDE_LENGTH_WIDTH'(PIVOT_POINT + 3)) ? '0 :
        EXP_WIDTH'((WIDE_LENGTH_WIDTH'(PIVOT_POINT + 3) - length) >> 1);
    pivot_bad <= (pivot <= 0) || (pivot < threshold);
  end

  logic unused_row;
  assign unused_row = ^row;

endmodule
