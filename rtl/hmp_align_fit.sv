module hmp_align_fit
  import hmp_pkg::*;
  import hmp_align_farrow_pkg::*;
#(
    parameter int unsigned CAPTURE_LEN = 4096,
    parameter int unsigned STEP_WIDTH = 13,
    parameter int unsigned LAG_WIDTH = 8,
    parameter int unsigned CORR_WIDTH = 35,
    parameter int unsigned MU_WIDTH = 15,
    parameter int unsigned INDEX_WIDTH = 12,
    parameter int unsigned POSITION_WIDTH = 14,
    parameter int unsigned TAP_CENTRE = 3,
    parameter int unsigned HORNER_UPDATE = 4,
    parameter int unsigned FIT_WAIT = 5,
    parameter int unsigned FIT_RANGE = 6,
    parameter int unsigned GAIN_RE_WAIT = 4,
    parameter int unsigned GAIN_IM_LOAD = 5
) (
    input logic clk,
    input logic rst_n,

    input logic fitting,
    input logic tapping,
    input logic gaining,
    input logic [STEP_WIDTH-1:0] step,
    input logic [1:0] order,

    input logic signed [LAG_WIDTH-1:0] delay,
    input logic [CORR_WIDTH-1:0] best_value,
    input logic [CORR_WIDTH-1:0] left_value,
    input logic [CORR_WIDTH-1:0] right_value,
    input logic signed [MAC_LANES-1:0][ACC_WIDTH-1:0] acc_re,
    input logic signed [MAC_LANES-1:0][ACC_WIDTH-1:0] acc_im,

    output logic divide_done,

    // horner results
    output logic tap_write,
    output logic [2:0] tap_index,
    output logic signed [FARROW_COEF_WIDTH-1:0] tap_value,

    output logic [SAMPLE_WIDTH-1:0] frac,
    output logic [IQ_WIDTH-1:0] gain,
    output logic [INDEX_WIDTH-1:0] n_first,
    output logic [INDEX_WIDTH-1:0] n_last,
    output logic [MU_WIDTH-1:0] mu,
    output logic signed [LAG_WIDTH-1:0] base
);

  localparam int unsigned SAMPLE_MAX = (1 << (SAMPLE_WIDTH - 1)) - 1;
  localparam int unsigned GAIN_SHIFT = 3;
  localparam int unsigned QUOTIENT_WIDTH = 17;

  typedef logic signed [LAG_WIDTH-1:0] lag_t;
  typedef logic signed [POSITION_WIDTH-1:0] position_t;
  typedef logic signed [ACC_WIDTH-1:0] wide_t;

  localparam lag_t CENTRE_LAG = lag_t'(TAP_CENTRE);
  localparam lag_t TAIL_LAG = lag_t'(FARROW_TAPS - TAP_CENTRE);

  typedef enum logic [2:0] {
    ALU_FIT_NUM,
    ALU_FIT_SUM,
    ALU_FIT_DEN,
    ALU_HORNER,
    ALU_GAIN_DEN,
    ALU_GAIN_RE,
    ALU_GAIN_IM
  } alu_e;

  // The operation is decoded from the step a cycle before the adder uses it, so the step
  // counter reaches only this register and not the 48-bit operand multiplexers.
  alu_e alu_next;
  alu_e alu_op;
  logic [2:0] horner_tap;
  logic horner_issue;

  always_comb begin
    alu_next = ALU_FIT_NUM;
    unique case (1'b1)
      fitting:
      alu_next = step == '0 ? ALU_FIT_NUM : (step == STEP_WIDTH'(1) ? ALU_FIT_SUM : ALU_FIT_DEN);
      tapping: alu_next = ALU_HORNER;
      gaining:
      alu_next = step == '0 ? ALU_GAIN_DEN : (step == STEP_WIDTH'(1) ? ALU_GAIN_RE : ALU_GAIN_IM);
      default: alu_next = ALU_FIT_NUM;
    endcase
  end

  assign horner_issue = tapping && step >= STEP_WIDTH'(HORNER_UPDATE) &&
      step < STEP_WIDTH'(HORNER_UPDATE + FARROW_TAPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_op <= ALU_FIT_NUM;
      tap_write <= 1'b0;
      horner_tap <= '0;
    end else begin
      alu_op <= alu_next;
      tap_write <= horner_issue;
      horner_tap <= 3'(step - STEP_WIDTH'(HORNER_UPDATE));
    end
  end

  assign tap_index = horner_tap;

  // shared adder of the fit, the horner steps and the gain
  wide_t alu_x;
  wide_t alu_y;
  logic alu_carry;
  wide_t alu_sum;
  wide_t sum;
  logic signed [FARROW_COEF_WIDTH-1:0] horner_coef;

  always_comb begin
    horner_coef = FARROW_COEF[horner_tap][order];
    alu_carry   = 1'b0;
    unique case (alu_op)
      ALU_FIT_NUM: begin
        alu_x = wide_t'(right_value);
        alu_y = ~wide_t'(left_value);
        alu_carry = 1'b1;
      end
      ALU_FIT_SUM: begin
        alu_x = wide_t'(left_value);
        alu_y = wide_t'(right_value);
      end
      ALU_FIT_DEN: begin
        alu_x = wide_t'({best_value, 1'b0});
        alu_y = ~sum;
        alu_carry = 1'b1;
      end
      ALU_HORNER: begin
        alu_x = horner_tap[2] ? acc_im[horner_tap[1:0]] : acc_re[horner_tap[1:0]];
        alu_y = (wide_t'(horner_coef) <<< MU_WIDTH) | (wide_t'(1) <<< (MU_WIDTH - 1));
      end
      ALU_GAIN_DEN: begin
        alu_x = acc_re[2];
        alu_y = acc_re[3];
      end
      ALU_GAIN_RE: begin
        alu_x = acc_re[0];
        alu_y = acc_re[1];
      end
      default: begin
        alu_x = acc_im[0];
        alu_y = acc_im[1];
      end
    endcase
    alu_sum = alu_x + alu_y + wide_t'(alu_carry);
  end

  assign tap_value = alu_sum[MU_WIDTH+:FARROW_COEF_WIDTH];

  always_ff @(posedge clk) begin
    sum <= alu_sum;
  end

  // divider loads by step
  logic [ACC_WIDTH-1:0] magnitude;
  logic negative;
  logic denominator_zero;
  logic dividend_load;
  logic divide_start;
  logic divisor_load;
  logic [ACC_WIDTH-1:0] divisor_value;
  logic [QUOTIENT_WIDTH-1:0] quotient;
  logic [SAMPLE_WIDTH:0] rounded_quotient;

  assign magnitude = sum[ACC_WIDTH-1] ? ACC_WIDTH'(-sum) : ACC_WIDTH'(sum);

  always_comb begin
    dividend_load = 1'b0;
    divisor_load  = 1'b0;
    divide_start  = 1'b0;
    divisor_value = ACC_WIDTH'(sum <<< 1);
    if (fitting) begin
      dividend_load = step == STEP_WIDTH'(2);
      divisor_load  = step == STEP_WIDTH'(FIT_WAIT - 1);
      divide_start  = step == STEP_WIDTH'(FIT_WAIT - 1);
    end else if (gaining) begin
      divisor_value = ACC_WIDTH'(sum <<< GAIN_SHIFT);
      divisor_load  = step == STEP_WIDTH'(2);
      dividend_load = step == STEP_WIDTH'(GAIN_RE_WAIT - 1) || step == STEP_WIDTH'(GAIN_IM_LOAD);
      divide_start  = dividend_load;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      negative <= 1'b0;
      denominator_zero <= 1'b0;
    end else begin
      if (dividend_load) begin
        negative <= sum[ACC_WIDTH-1];
      end
      if (gaining && step == STEP_WIDTH'(2)) begin
        denominator_zero <= sum == '0;
      end
    end
  end

  hmp_align_divider #(
      .WIDTH(ACC_WIDTH),
      .QUOTIENT_WIDTH(QUOTIENT_WIDTH)
  ) u_divider (
      .clk(clk),
      .rst_n(rst_n),
      .dividend_load(dividend_load),
      .dividend(magnitude),
      .divisor_load(divisor_load),
      .divisor(divisor_value),
      .start(divide_start),
      .done(divide_done),
      .quotient(quotient)
  );

  assign rounded_quotient = (SAMPLE_WIDTH + 1)'(quotient[SAMPLE_WIDTH-1:0]) + 1'b1;

  logic unused_round_bit;
  assign unused_round_bit = rounded_quotient[0];

  // results
  logic [SAMPLE_WIDTH-1:0] fraction;
  logic [SAMPLE_WIDTH-1:0] gain_magnitude;
  logic [SAMPLE_WIDTH-1:0] gain_value;
  logic fraction_negative;

  assign fraction = SAMPLE_WIDTH'(rounded_quotient[SAMPLE_WIDTH:1]);
  assign fraction_negative = negative && fraction != '0;
  assign gain_magnitude = (quotient[QUOTIENT_WIDTH-1] || fraction[SAMPLE_WIDTH-1]) ?
      SAMPLE_WIDTH'(SAMPLE_MAX) : fraction;
  assign gain_value = denominator_zero ? '0 : (negative ? -gain_magnitude : gain_magnitude);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac <= '0;
      gain <= '0;
      n_first <= '0;
      n_last <= '0;
      mu <= '0;
      base <= '0;
    end else begin
      if (fitting && divide_done) begin
        frac <= fraction_negative ? -fraction : fraction;
        mu   <= fraction_negative ? MU_WIDTH'(-fraction) : MU_WIDTH'(fraction);
        base <= delay - LAG_WIDTH'(fraction_negative);
      end
      if (fitting && step == STEP_WIDTH'(FIT_RANGE)) begin
        n_first <= base < CENTRE_LAG ? INDEX_WIDTH'(CENTRE_LAG - base) : '0;
        n_last <= base > -TAIL_LAG ?
            INDEX_WIDTH'(position_t'(CAPTURE_LEN - FARROW_TAPS + TAP_CENTRE) - position_t'(base)) :
            INDEX_WIDTH'(CAPTURE_LEN - 1);
      end
      if (gaining && divide_done) begin
        if (step == STEP_WIDTH'(GAIN_RE_WAIT)) begin
          gain[0+:SAMPLE_WIDTH] <= gain_value;
        end else begin
          gain[SAMPLE_WIDTH+:SAMPLE_WIDTH] <= gain_value;
        end
      end
    end
  end

endmodule
