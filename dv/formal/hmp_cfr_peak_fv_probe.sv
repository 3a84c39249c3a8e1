module hmp_cfr_peak_fv_probe #(
    parameter int unsigned NUM_CPG = 2,
    parameter int unsigned WIDTH   = 8
) (
    input logic [WIDTH-1:0] busy_count[NUM_CPG]
);

  logic [NUM_CPG-1:0][WIDTH-1:0] count;

  for (genvar index = 0; index < NUM_CPG; index++) begin : g_count
    assign count[index] = busy_count[index];
  end

endmodule

// The busy counts are an unpacked array, which a hierarchical reference cannot read, so the
// probe copies them into a packed vector.
bind hmp_cfr_peak hmp_cfr_peak_fv_probe #(
    .NUM_CPG(NUM_CPG),
    .WIDTH  (BUSY_WIDTH)
) u_count_probe (.busy_count(busy_count));
