module hmp_nco
  import hmp_pkg::*;
  import hmp_coef_pkg::*;
(
    input logic clk,
    input logic [SINE_INDEX_WIDTH+1:0] angle,
    output sample_t sine,
    output sample_t cosine
);

  localparam int unsigned INDEX_WIDTH = SINE_INDEX_WIDTH;

  logic [1:0] quadrant;
  logic [INDEX_WIDTH-1:0] index;
  logic [INDEX_WIDTH-1:0] sine_index;
  logic [INDEX_WIDTH-1:0] cosine_index;
  logic sine_negative;
  logic cosine_negative;
  sample_t sine_magnitude;
  sample_t cosine_magnitude;

  assign quadrant = angle[INDEX_WIDTH+:2];
  assign index = angle[INDEX_WIDTH-1:0];

  // odd quadrants read the table backwards; cosine is one quadrant ahead
  assign sine_index = quadrant[0] ? ~index : index;
  assign cosine_index = quadrant[0] ? index : ~index;
  assign sine_negative = quadrant[1];
  assign cosine_negative = quadrant[1] ^ quadrant[0];

  assign sine_magnitude = SINE_QUARTER[sine_index];
  assign cosine_magnitude = SINE_QUARTER[cosine_index];

  always_ff @(posedge clk) begin
    sine   <= sine_negative ? -sine_magnitude : sine_magnitude;
    cosine <= cosine_negative ? -cosine_magnitude : cosine_magnitude;
  end

endmodule
