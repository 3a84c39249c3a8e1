module hmp_carrier_sum_tree #(
    parameter int unsigned COUNT = 4,
    parameter int unsigned WIDTH = 36,
    parameter int unsigned RADIX = 4
) (
    input logic clk,
    input logic signed [WIDTH-1:0] terms[COUNT],
    output logic signed [WIDTH-1:0] sums[(COUNT+RADIX-1)/RADIX]
);

  localparam int unsigned GROUPS = (COUNT + RADIX - 1) / RADIX;

  logic signed [WIDTH-1:0] group_sum[GROUPS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_sum[g] = terms[g*RADIX];
      for (int k = 1; k < RADIX; k++) begin
        if (g * RADIX + k < COUNT) begin
          group_sum[g] = group_sum[g] + terms[g*RADIX+k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    sums <= group_sum;
  end

endmodule
