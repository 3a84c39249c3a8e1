module hmp_chan_fir
  import hmp_pkg::*;
  import hmp_coef_pkg::*;
#(
    parameter int unsigned LEVELS = 3
) (
    input logic clk,
    input iq_t taps[CHAN_TAPS],
    output iq_t filtered
);

  localparam int unsigned TERMS = (CHAN_TAPS + 1) / 2;
  localparam int unsigned CENTER = CHAN_TAPS / 2;
  localparam int unsigned FOLD_WIDTH = SAMPLE_WIDTH + 1;
  localparam int unsigned PARTS = 2;

  // enough bits for the largest sum and its rounding constant
  function automatic int unsigned sum_width();
    longint bound = longint'(1) << (COEF_FRAC - 1);
    for (int k = 0; k < CHAN_TAPS; k++) begin
      longint coef = longint'(CHAN_COEF[k]);
      bound += ((coef < 0) ? -coef : coef) << (SAMPLE_WIDTH - 1);
    end
    return $clog2(bound + 1) + 1;
  endfunction

  localparam int unsigned SUM_WIDTH = sum_width();

  sample_t result[PARTS];

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic signed [FOLD_WIDTH-1:0] folded  [TERMS];
    logic signed [ SUM_WIDTH-1:0] product [TERMS];
    logic signed [ SUM_WIDTH-1:0] sum;
    logic signed [ SUM_WIDTH-1:0] rounded;

    // symmetric fold
    always_ff @(posedge clk) begin
      for (int k = 0; k < CENTER; k++) begin
        folded[k] <= FOLD_WIDTH'($signed(taps[k][part*SAMPLE_WIDTH+:SAMPLE_WIDTH])) +
            FOLD_WIDTH'($signed(taps[CHAN_TAPS-1-k][part*SAMPLE_WIDTH+:SAMPLE_WIDTH]));
      end
      folded[CENTER] <= FOLD_WIDTH'($signed(taps[CENTER][part*SAMPLE_WIDTH+:SAMPLE_WIDTH]));
    end

    for (genvar k = 0; k < TERMS; k++) begin : g_tap
      hmp_csd_mult #(
          .COEF(int'(CHAN_COEF[k])),
          .IN_WIDTH(FOLD_WIDTH),
          .OUT_WIDTH(SUM_WIDTH)
      ) u_mult (
          .clk(clk),
          .operand(folded[k]),
          .product(product[k])
      );
    end

    hmp_carrier_sum_tree #(
        .COUNT (TERMS),
        .WIDTH (SUM_WIDTH),
        .LEVELS(LEVELS)
    ) u_tree (
        .clk  (clk),
        .terms(product),
        .sum  (sum)
    );

    // round and saturate
    assign rounded = (sum + (SUM_WIDTH'(1) <<< (COEF_FRAC - 1))) >>> COEF_FRAC;

    always_ff @(posedge clk) begin
      result[part] <= saturate(64'(rounded));
    end
  end

  assign filtered = '{q: result[1], i: result[0]};

endmodule
