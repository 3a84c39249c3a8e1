module hmp_ram_2p #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(WORDS)
) (
    input logic clk,

    // write port
    input logic write,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic [WIDTH-1:0] wdata,

    // read port
    input logic read,
    input logic [ADDR_WIDTH-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

`ifdef HMP_IHP_MACROS

  localparam bit IS_256X32 = (WORDS == 256) && (WIDTH == 32);
  localparam bit IS_512X32 = (WORDS == 512) && (WIDTH == 32);

  // port a writes and port b reads, delay inputs tied high, bist unused
  if (IS_256X32) begin : g_256x32
    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(write),
        .A_WEN(write),
        .A_REN(1'b0),
        .A_ADDR(waddr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0),
        .B_CLK(clk),
        .B_MEN(read),
        .B_WEN(1'b0),
        .B_REN(read),
        .B_ADDR(raddr),
        .B_DIN('0),
        .B_DLY(1'b1),
        .B_DOUT(rdata),
        .B_BM('0),
        .B_BIST_CLK(1'b0),
        .B_BIST_EN(1'b0),
        .B_BIST_MEN(1'b0),
        .B_BIST_WEN(1'b0),
        .B_BIST_REN(1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN('0),
        .B_BIST_BM('0)
    );
  end else if (IS_512X32) begin : g_512x32
    RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(write),
        .A_WEN(write),
        .A_REN(1'b0),
        .A_ADDR(waddr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0),
        .B_CLK(clk),
        .B_MEN(read),
        .B_WEN(1'b0),
        .B_REN(read),
        .B_ADDR(raddr),
        .B_DIN('0),
        .B_DLY(1'b1),
        .B_DOUT(rdata),
        .B_BM('0),
        .B_BIST_CLK(1'b0),
        .B_BIST_EN(1'b0),
        .B_BIST_MEN(1'b0),
        .B_BIST_WEN(1'b0),
        .B_BIST_REN(1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN('0),
        .B_BIST_BM('0)
    );
  end else begin : g_unsupported
    $error("hmp_ram_2p: no SG13G2 macro for this size");
  end

`else

  logic [WIDTH-1:0] memory[WORDS];

  // a read of the address being written returns the old word
  always_ff @(posedge clk) begin
    if (write) begin
      memory[waddr] <= wdata;
    end
    if (read) begin
      rdata <= memory[raddr];
    end
  end

`endif

endmodule
