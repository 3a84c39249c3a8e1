module hmp_nco
  import hmp_pkg::*;
  import hmp_coef_pkg::*;
(
    input logic clk,
    input logic [SINE_INDEX_WIDTH+1:0] angle,
    output sample_t cosine,
    output logic signed [SAMPLE_WIDTH:0] sine_plus_cosine,
    output logic signed [SAMPLE_WIDTH:0] sine_minus_cosine
);

  localparam int unsigned INDEX_WIDTH = $clog2(NCO_ENTRIES);

  typedef logic [NCO_FIELD_WIDTH-1:0] field_t;

  logic [1:0] quadrant;
  logic upper_octant;
  logic [INDEX_WIDTH-1:0] index;

  logic [1:0] read_quadrant;
  logic read_upper;
  logic [INDEX_WIDTH-1:0] read_index;

  logic [1:0] word_quadrant;
  logic word_upper;
  logic [NCO_WORD_WIDTH-1:0] word;
  field_t low_field;
  field_t high_field;
  sample_t octant_sine;
  sample_t octant_cosine;
  sample_t sine_next;
  sample_t cosine_next;

  // octant fold
  assign quadrant = angle[SINE_INDEX_WIDTH+:2];
  assign upper_octant = angle[SINE_INDEX_WIDTH-1];
  assign index = upper_octant ? ~angle[INDEX_WIDTH-1:0] : angle[INDEX_WIDTH-1:0];

  always_ff @(posedge clk) begin
    read_quadrant <= quadrant;
    read_upper <= upper_octant;
    read_index <= index;
  end

  // one table read gives both values
  always_ff @(posedge clk) begin
    word_quadrant <= read_quadrant;
    word_upper <= read_upper;
    word <= NCO_OCTANT[read_index];
  end

  // the upper octant swaps the fields, and the quadrant rotates and negates
  assign low_field = word[NCO_FIELD_WIDTH-1:0];
  assign high_field = word[NCO_WORD_WIDTH-1:NCO_FIELD_WIDTH];
  assign octant_sine = SAMPLE_WIDTH'(word_upper ? high_field : low_field);
  assign octant_cosine = SAMPLE_WIDTH'(word_upper ? low_field : high_field);

  always_comb begin
    unique case (word_quadrant)
      2'd0: begin
        sine_next   = octant_sine;
        cosine_next = octant_cosine;
      end
      2'd1: begin
        sine_next   = octant_cosine;
        cosine_next = -octant_sine;
      end
      2'd2: begin
        sine_next   = -octant_sine;
        cosine_next = -octant_cosine;
      end
      default: begin
        sine_next   = -octant_cosine;
        cosine_next = octant_sine;
      end
    endcase
  end

  // The mixer pre-adds are formed here, a stage ahead of the products, so that no
  // adder sits between the table and a multiplier.
  always_ff @(posedge clk) begin
    cosine <= cosine_next;
    sine_plus_cosine <= (SAMPLE_WIDTH + 1)'(sine_next) + (SAMPLE_WIDTH + 1)'(cosine_next);
    sine_minus_cosine <= (SAMPLE_WIDTH + 1)'(sine_next) - (SAMPLE_WIDTH + 1)'(cosine_next);
  end

endmodule
