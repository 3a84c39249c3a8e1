module hmp_ram_1p #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(WORDS)
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] wmask,
    output logic [WIDTH-1:0] rdata
);

`ifdef HMP_IHP_MACROS

  localparam bit IS_256X64 = (WORDS == 256) && (WIDTH == 64);
  localparam bit IS_2048X64 = (WORDS == 2048) && (WIDTH == 64);
  localparam bit IS_1024X64 = (WORDS == 1024) && (WIDTH == 64);
  localparam bit IS_512X64 = (WORDS == 512) && (WIDTH == 64);
  localparam bit IS_1024X32 = (WORDS == 1024) && (WIDTH == 32);

  // the delay inputs are tied high and the bist port is unused
  if (IS_256X64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(enable),
        .A_WEN(enable & write),
        .A_REN(enable & ~write),
        .A_ADDR(addr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(rdata),
        .A_BM(wmask),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (IS_2048X64) begin : g_2048x64
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(enable),
        .A_WEN(enable & write),
        .A_REN(enable & ~write),
        .A_ADDR(addr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(rdata),
        .A_BM(wmask),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (IS_1024X64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(enable),
        .A_WEN(enable & write),
        .A_REN(enable & ~write),
        .A_ADDR(addr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(rdata),
        .A_BM(wmask),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (IS_512X64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(enable),
        .A_WEN(enable & write),
        .A_REN(enable & ~write),
        .A_ADDR(addr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(rdata),
        .A_BM(wmask),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (IS_1024X32) begin : g_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(enable),
        .A_WEN(enable & write),
        .A_REN(enable & ~write),
        .A_ADDR(addr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(rdata),
        .A_BM(wmask),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else begin : g_unsupported
    $error("hmp_ram_1p: no SG13G2 macro for this size");
  end

`else

  logic [WIDTH-1:0] memory[WORDS];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wmask[bit_index]) begin
            memory[addr][bit_index] <= wdata[bit_index];
          end
        end
      end else begin
        rdata <= memory[addr];
      end
    end
  end

`endif

endmodule
