module hmp_gram_fv_probe #(
    parameter int unsigned STAGES = 24,
    parameter int unsigned WIDTH  = 6
) (
    input logic [WIDTH-1:0] flags[1:STAGES-1]
);

  logic [STAGES-1:0] stage_busy;
  logic [STAGES-1:0] stage_row;

  assign stage_busy[0] = 1'b0;
  assign stage_row[0]  = 1'b0;

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
    assign stage_busy[stage] = flags[stage] != '0;
    assign stage_row[stage]  = flags[stage][2:0] != '0;
  end

endmodule

// The stage flags are an unpacked array, which a hierarchical reference cannot read, so the
// probe marks each busy stage, and each stage that carries a row, in a packed vector.
bind hmp_gram_sched hmp_gram_fv_probe #(
    .STAGES(STAGES),
    .WIDTH ($bits(flags_t))
) u_stage_probe (.flags(flags_q));
