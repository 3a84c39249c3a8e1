module hmp_carrier_sum_tree #(
    parameter int unsigned COUNT  = 4,
    parameter int unsigned WIDTH  = 36,
    parameter int unsigned LEVELS = 1
) (
    input logic clk,
    input logic signed [WIDTH-1:0] terms[COUNT],
    output logic signed [WIDTH-1:0] sum
);

  // four operands per stage: one compressor level and one carry adder
  localparam int unsigned RADIX = 4;
  localparam int unsigned GROUPS = (COUNT + RADIX - 1) / RADIX;

  logic signed [WIDTH-1:0] group_sum[GROUPS];
  logic signed [WIDTH-1:0] partial  [GROUPS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum[g] = '0;
      for (int k = 0; k < RADIX; k++) begin
        if (g * RADIX + k < COUNT) begin
          group_sum[g] = group_sum[g] + terms[g*RADIX+k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    partial <= group_sum;
  end

  if (LEVELS == 1) begin : g_last
    if (GROUPS != 1) begin : g_depth
      $error("hmp_carrier_sum_tree: too many terms for the given levels");
    end
    assign sum = partial[0];
  end else begin : g_next
    hmp_carrier_sum_tree #(
        .COUNT (GROUPS),
        .WIDTH (WIDTH),
        .LEVELS(LEVELS - 1)
    ) u_next (
        .clk  (clk),
        .terms(partial),
        .sum  (sum)
    );
  end

endmodule
