module hmp_recip #(
    parameter int unsigned WIDTH = 33,
    parameter int unsigned FRAC = 30,
    parameter int unsigned ITERATIONS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // value in [1, 4), result 1 / value, both with FRAC fractional bits
    input logic start,
    input logic [WIDTH-1:0] value,
    output logic done,
    output logic [WIDTH-1:0] result,

    // products on the shared array, one piece a lane
    output logic mac_issue,
    output logic [hmp_pkg::MAC_LANES-1:0][hmp_pkg::MAC_WIDTH-2:0] mac_left,
    output logic [hmp_pkg::MAC_LANES-1:0][hmp_pkg::MAC_WIDTH-2:0] mac_right,
    input logic [hmp_pkg::MAC_LANES-1:0][hmp_pkg::ACC_WIDTH-1:0] mac_product
);

  localparam int unsigned MANT = 32;
  localparam int unsigned HALF = 17;
  localparam int unsigned OPERAND = 2 * HALF;
  localparam int unsigned PRODUCT = 2 * OPERAND;
  localparam int unsigned SEED_INDEX_WIDTH = 4;
  localparam int unsigned SEED_ENTRIES = 1 << SEED_INDEX_WIDTH;
  localparam int unsigned SEED_WIDTH = 5;
  localparam int unsigned PIECES = 4;

  typedef enum logic [2:0] {
    IDLE,
    SEED,
    TIMES_VALUE,
    CORRECT,
    TIMES_ESTIMATE,
    UPDATE,
    FINISH
  } state_e;

  // Seed of 2^5 / m at the centre of each of the 16 intervals of m in [1, 2). Its error is
  // below 2^-4.6, so three Newton steps reach 2^-37, past the truncation of the 32-bit steps.
  function automatic logic [SEED_WIDTH-1:0] seed_value(int unsigned index);
    int unsigned denominator;
    denominator = 2 * (SEED_ENTRIES + index) + 1;
    return SEED_WIDTH'(((1 << (SEED_WIDTH + SEED_INDEX_WIDTH + 1)) + denominator / 2) / denominator);
  endfunction

  // the unsigned pieces must fit the signed operands of the array
  if (HALF != hmp_pkg::MAC_WIDTH - 1) begin : g_piece_check
    $error("hmp_recip: a piece must be one bit narrower than the array operands");
  end

  if ((WIDTH != 33) || (FRAC != 30)) begin : g_format_check
    $error("hmp_recip: the normalization assumes a 33-bit value with 30 fractional bits");
  end

  state_e state_q;
  logic [$clog2(ITERATIONS+1)-1:0] iteration_q;
  logic [2:0] piece_q;
  logic [MANT-1:0] mantissa_q;
  logic halve_q;
  logic [MANT-1:0] estimate_q;
  logic [OPERAND-1:0] left_q;
  logic [OPERAND-1:0] right_q;
  logic multiplying;
  logic [PRODUCT-1:0] accumulator_q;
  logic [SEED_INDEX_WIDTH-1:0] seed_index;
  logic [SEED_WIDTH-1:0] seed;
  logic [OPERAND:0] scaled_value;
  logic [PRODUCT-1:0] scaled_estimate;
  logic [OPERAND:0] correction;

  assign seed_index = mantissa_q[MANT-2-:SEED_INDEX_WIDTH];

  always_comb begin
    seed = '0;
    for (int index = 0; index < SEED_ENTRIES; index++) begin
      if (seed_index == SEED_INDEX_WIDTH'(index)) begin
        seed = seed_value(index);
      end
    end
  end

  // pieces high-high, high-low, low-high and low-low on lanes 0 to 3, issued once a product
  assign multiplying = (state_q == TIMES_VALUE) || (state_q == TIMES_ESTIMATE);
  assign mac_issue = multiplying && (piece_q == '0);
  assign mac_left = {
    left_q[HALF-1:0], left_q[HALF-1:0], left_q[OPERAND-1:HALF], left_q[OPERAND-1:HALF]
  };
  assign mac_right = {
    right_q[HALF-1:0], right_q[OPERAND-1:HALF], right_q[HALF-1:0], right_q[OPERAND-1:HALF]
  };

  always_ff @(posedge clk) begin
    if (multiplying && (piece_q == 3'(hmp_pkg::MAC_LATENCY))) begin
      accumulator_q <= (PRODUCT'(mac_product[0]) << (2 * HALF)) +
          ((PRODUCT'(mac_product[1]) + PRODUCT'(mac_product[2])) << HALF) + PRODUCT'(mac_product[3]);
    end
  end

  // m x with 31 + 32 fractional bits, then 2 - m x and x (2 - m x) with 32 + 32
  assign scaled_value = (OPERAND + 1)'(accumulator_q >> (MANT - 1));
  assign correction = (OPERAND + 1)'(1) << (MANT + 1);
  assign scaled_estimate = accumulator_q >> MANT;

  // sequence
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= IDLE;
      iteration_q <= '0;
      piece_q <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        IDLE: begin
          if (start) begin
            iteration_q <= '0;
            state_q <= SEED;
          end
        end
        SEED: begin
          state_q <= TIMES_VALUE;
          piece_q <= '0;
        end
        TIMES_VALUE: begin
          piece_q <= piece_q + 3'd1;
          if (piece_q == 3'(PIECES + 1)) begin
            state_q <= CORRECT;
          end
        end
        CORRECT: begin
          state_q <= TIMES_ESTIMATE;
          piece_q <= '0;
        end
        TIMES_ESTIMATE: begin
          piece_q <= piece_q + 3'd1;
          if (piece_q == 3'(PIECES + 1)) begin
            state_q <= UPDATE;
          end
        end
        UPDATE: begin
          iteration_q <= iteration_q + 1'b1;
          if (32'(iteration_q) == ITERATIONS - 1) begin
            state_q <= FINISH;
          end else begin
            state_q <= TIMES_VALUE;
            piece_q <= '0;
          end
        end
        default: begin
          done <= 1'b1;
          state_q <= IDLE;
        end
      endcase
    end
  end

  // operands and estimate
  always_ff @(posedge clk) begin
    case (state_q)
      IDLE: begin
        if (start) begin
          halve_q <= value[MANT-1];
          mantissa_q <= value[MANT-1] ? value[MANT-1:0] : {value[MANT-2:0], 1'b0};
        end
      end
      SEED: begin
        estimate_q <= {seed, (MANT - SEED_WIDTH)'(0)};
        left_q <= OPERAND'(mantissa_q);
        right_q <= OPERAND'({seed, (MANT - SEED_WIDTH)'(0)});
      end
      CORRECT: begin
        left_q  <= OPERAND'(estimate_q);
        right_q <= OPERAND'(correction - scaled_value);
      end
      UPDATE: begin
        estimate_q <= (|scaled_estimate[PRODUCT-1:MANT]) ? '1 : scaled_estimate[MANT-1:0];
        left_q <= OPERAND'(mantissa_q);
        right_q <= OPERAND'((|scaled_estimate[PRODUCT-1:MANT]) ? '1 : scaled_estimate[MANT-1:0]);
      end
      FINISH: begin
        result <= halve_q ? WIDTH'(estimate_q >> 3) : WIDTH'(estimate_q >> 2);
      end
      default: ;
    endcase
  end

endmodule
