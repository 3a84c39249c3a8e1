module hmp_tap (
    input logic clk,
    input logic rst_n,
    input logic composite_valid,
    input logic composite_mark,
    input logic [31:0] composite_data,
    input logic interp_valid,
    input logic interp_mark,
    input logic [63:0] interp_data,
    input logic cfr1_valid,
    input logic cfr1_mark,
    input logic [63:0] cfr1_data,
    input logic cfr2_valid,
    input logic cfr2_mark,
    input logic [63:0] cfr2_data,
    input logic act_valid,
    input logic act_mark,
    input logic [63:0] act_data,
    input logic lut_write,
    input logic [2:0] lut_branch,
    input logic [5:0] lut_entry,
    input logic [2*hmp_pkg::LUT_WIDTH-1:0] lut_wdata,
    input logic lut_mark_stale,
    input logic lut_build_pass,
    input logic lut_swap_req,
    input logic lut_swap_ack
);

  import "DPI-C" function void hmp_tap_cycle(
    input bit reset_n,
    input bit composite_valid,
    input bit composite_mark,
    input int unsigned composite_data,
    input bit interp_valid,
    input bit interp_mark,
    input longint unsigned interp_data,
    input bit cfr1_valid,
    input bit cfr1_mark,
    input longint unsigned cfr1_data,
    input bit cfr2_valid,
    input bit cfr2_mark,
    input longint unsigned cfr2_data,
    input bit act_valid,
    input bit act_mark,
    input longint unsigned act_data
  );

  import "DPI-C" function void hmp_tap_lut(
    input bit reset_n,
    input bit write,
    input int unsigned branch,
    input int unsigned entry,
    input int unsigned wdata,
    input bit mark_stale,
    input bit build_pass,
    input bit swap_req,
    input bit swap_ack
  );

  // build-port entry in the LUT window layout, I [13:0] and Q [29:16]
  localparam int unsigned LutWidth = hmp_pkg::LUT_WIDTH;
  logic [31:0] lut_word;
  assign lut_word = {
    {(16 - LutWidth) {1'b0}},
    lut_wdata[2*LutWidth-1:LutWidth],
    {(16 - LutWidth) {1'b0}},
    lut_wdata[LutWidth-1:0]
  };

  // values seen at the edge that ends each cycle
  always @(posedge clk) begin
    hmp_tap_cycle(rst_n, composite_valid, composite_mark, composite_data, interp_valid, interp_mark,
                  interp_data, cfr1_valid, cfr1_mark, cfr1_data, cfr2_valid, cfr2_mark, cfr2_data,
                  act_valid, act_mark, act_data);
    hmp_tap_lut(rst_n, lut_write, {29'd0, lut_branch}, {26'd0, lut_entry}, lut_word, lut_mark_stale,
                lut_build_pass, lut_swap_req, lut_swap_ack);
  end

endmodule

bind hmp_top hmp_tap u_tap (
    .clk(clk),
    .rst_n(rst_n),
    .composite_valid(composite.valid),
    .composite_mark(composite.mark),
    .composite_data(composite.data),
    .interp_valid(interp_out.valid),
    .interp_mark(interp_out.mark),
    .interp_data(interp_out.data),
    .cfr1_valid(cfr1_out.valid),
    .cfr1_mark(cfr1_out.mark),
    .cfr1_data(cfr1_out.data),
    .cfr2_valid(cfr2_out.valid),
    .cfr2_mark(cfr2_out.mark),
    .cfr2_data(cfr2_out.data),
    .act_valid(act_out.valid),
    .act_mark(act_out.mark),
    .act_data(act_out.data),
    .lut_write(lut_build.write),
    .lut_branch(lut_build.branch),
    .lut_entry(lut_build.entry),
    .lut_wdata(lut_build.wdata),
    .lut_mark_stale(lut_build.mark_stale),
    .lut_build_pass(lut_build.build_pass),
    .lut_swap_req(lut_build.swap_req),
    .lut_swap_ack(lut_build.swap_ack)
);
