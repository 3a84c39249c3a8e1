module hmp_magnitude #(
    parameter int unsigned WIDTH = hmp_pkg::SAMPLE_WIDTH,
    parameter int unsigned TAG_WIDTH = 1,
    localparam int unsigned POWER_WIDTH = 2 * WIDTH,
    localparam int unsigned REMAINDER_WIDTH = WIDTH + 3,
    localparam int unsigned ROOT_BITS_PER_STAGE = 2,
    localparam int unsigned ROOT_STAGES = WIDTH / ROOT_BITS_PER_STAGE,
    localparam int unsigned LATENCY = 2 + ROOT_STAGES
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic signed [WIDTH-1:0] in_i,
    input logic signed [WIDTH-1:0] in_q,
    input logic [TAG_WIDTH-1:0] in_tag,

    output logic out_valid,
    output logic [WIDTH-1:0] magnitude,
    output logic [TAG_WIDTH-1:0] out_tag
);

  logic [LATENCY-1:0] valid_q;
  logic [TAG_WIDTH-1:0] tag_q[LATENCY];

  logic signed [POWER_WIDTH-1:0] square_i;
  logic signed [POWER_WIDTH-1:0] square_q;
  logic [POWER_WIDTH-1:0] square_i_q;
  logic [POWER_WIDTH-1:0] square_q_q;
  logic [POWER_WIDTH-1:0] power_q;

  logic [POWER_WIDTH-1:0] radicand_q[ROOT_STAGES];
  logic [REMAINDER_WIDTH-1:0] remainder_q[ROOT_STAGES];
  logic [WIDTH-1:0] root_q[ROOT_STAGES];

  if ((WIDTH % ROOT_BITS_PER_STAGE) != 0) begin : g_width_check
    $error("hmp_magnitude: WIDTH must be a multiple of %0d", ROOT_BITS_PER_STAGE);
  end

  // valid and tag alongside the datapath
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // squares and power
  assign square_i = in_i * in_i;
  assign square_q = in_q * in_q;

  always_ff @(posedge clk) begin
    square_i_q <= unsigned'(square_i);
    square_q_q <= unsigned'(square_q);
    power_q <= square_i_q + square_q_q;
  end

  // restoring square root, two root bits per stage
  for (genvar stage = 0; stage < ROOT_STAGES; stage++) begin : g_root
    logic [POWER_WIDTH-1:0] radicand_in;
    logic [REMAINDER_WIDTH-1:0] remainder_in;
    logic [WIDTH-1:0] root_in;
    logic [POWER_WIDTH-1:0] radicand_next;
    logic [REMAINDER_WIDTH-1:0] remainder_next;
    logic [WIDTH-1:0] root_next;

    if (stage == 0) begin : g_first
      assign radicand_in = power_q;
      assign remainder_in = '0;
      assign root_in = '0;
    end else begin : g_next
      assign radicand_in = radicand_q[stage-1];
      assign remainder_in = remainder_q[stage-1];
      assign root_in = root_q[stage-1];
    end

    always_comb begin
      logic [REMAINDER_WIDTH-1:0] trial;
      radicand_next = radicand_in;
      remainder_next = remainder_in;
      root_next = root_in;
      for (int step = 0; step < ROOT_BITS_PER_STAGE; step++) begin
        remainder_next = {remainder_next[REMAINDER_WIDTH-3:0], radicand_next[POWER_WIDTH-1-:2]};
        radicand_next = radicand_next << 2;
        trial = REMAINDER_WIDTH'({root_next, 2'b01});
        if (remainder_next >= trial) begin
          remainder_next = remainder_next - trial;
          root_next = {root_next[WIDTH-2:0], 1'b1};
        end else begin
          root_next = {root_next[WIDTH-2:0], 1'b0};
        end
      end
    end

    always_ff @(posedge clk) begin
      radicand_q[stage] <= radicand_next;
      remainder_q[stage] <= remainder_next;
      root_q[stage] <= root_next;
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign magnitude = root_q[ROOT_STAGES-1];
  assign out_tag   = tag_q[LATENCY-1];

endmodule
