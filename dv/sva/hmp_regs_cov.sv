module hmp_regs_cov #(
    parameter int unsigned NUM_CARRIERS = 2,
    parameter int unsigned MEM_DEPTH = 4,
    parameter int unsigned LUT_ENTRIES = 32,
    parameter int unsigned NUM_CPG = 4,
    parameter int unsigned CAPTURE_LEN = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic [hmp_pkg::APB_ADDR_WIDTH-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr
);

  typedef enum int unsigned {
    CLASS_UNALIGNED,
    CLASS_UNMAPPED,
    CLASS_STROBE,
    CLASS_RO,
    CLASS_W1C,
    CLASS_RW,
    CLASS_COMMAND,
    CLASS_COMMITTED,
    CLASS_LUT,
    CLASS_PULSE1,
    CLASS_PULSE2,
    CLASS_COEF,
    CLASS_CAPTURE,
    CLASS_GRAM
  } class_e;

  // -Wall reports the members that verilator adds to every covergroup, and each sample()
  // argument as hiding itself
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  // register class and direction, as class * 2 + write
  covergroup cg_apb_access with function sample (
      int unsigned access,
      bit error
  );
    cp_error: coverpoint access iff (error) {
      bins unaligned_read = {CLASS_UNALIGNED * 2};
      bins unaligned_write = {CLASS_UNALIGNED * 2 + 1};
      bins unmapped_read = {CLASS_UNMAPPED * 2};
      bins unmapped_write = {CLASS_UNMAPPED * 2 + 1};
      bins partial_strobe_write = {CLASS_STROBE * 2 + 1};
      bins ro_write = {CLASS_RO * 2 + 1};
      bins rw_write = {CLASS_RW * 2 + 1};
      bins command_write = {CLASS_COMMAND * 2 + 1};
      bins committed_write = {CLASS_COMMITTED * 2 + 1};
      bins lut_read = {CLASS_LUT * 2};
      bins lut_write = {CLASS_LUT * 2 + 1};
      bins pulse1_write = {CLASS_PULSE1 * 2 + 1};
      bins pulse2_write = {CLASS_PULSE2 * 2 + 1};
      bins coef_read = {CLASS_COEF * 2};
      bins coef_write = {CLASS_COEF * 2 + 1};
      bins capture_read = {CLASS_CAPTURE * 2};
      bins capture_write = {CLASS_CAPTURE * 2 + 1};
      bins gram_read = {CLASS_GRAM * 2};
      bins gram_write = {CLASS_GRAM * 2 + 1};
    }
    cp_accepted: coverpoint access iff (!error) {
      bins ro_read = {CLASS_RO * 2};
      bins w1c_read = {CLASS_W1C * 2};
      bins w1c_write = {CLASS_W1C * 2 + 1};
      bins rw_read = {CLASS_RW * 2};
      bins rw_write = {CLASS_RW * 2 + 1};
      bins command_read = {CLASS_COMMAND * 2};
      bins command_write = {CLASS_COMMAND * 2 + 1};
      bins committed_read = {CLASS_COMMITTED * 2};
      bins committed_write = {CLASS_COMMITTED * 2 + 1};
      bins lut_write = {CLASS_LUT * 2 + 1};
      bins pulse1_read = {CLASS_PULSE1 * 2};
      bins pulse1_write = {CLASS_PULSE1 * 2 + 1};
      bins pulse2_read = {CLASS_PULSE2 * 2};
      bins pulse2_write = {CLASS_PULSE2 * 2 + 1};
      bins coef_read = {CLASS_COEF * 2};
      bins coef_write = {CLASS_COEF * 2 + 1};
      bins capture_read = {CLASS_CAPTURE * 2};
      bins gram_read = {CLASS_GRAM * 2};
    }
  endgroup

  covergroup cg_build_params with function sample (
      int unsigned carriers,
      int unsigned depth,
      int unsigned entries,
      int unsigned generators,
      int unsigned capture
  );
    cp_carriers: coverpoint carriers {
      bins carriers_1 = {1};
      bins carriers_2 = {2};
    }
    cp_depth: coverpoint depth {
      bins depth_2 = {2};
      bins depth_3 = {3};
      bins depth_4 = {4};
    }
    cp_entries: coverpoint entries {
      bins entries_16 = {16};
      bins entries_32 = {32};
      bins entries_64 = {64};
    }
    cp_generators: coverpoint generators {
      bins generators_2 = {2};
      bins generators_4 = {4};
      bins generators_8 = {8};
    }
    cp_capture: coverpoint capture {
      bins capture_1024 = {1024};
      bins capture_2048 = {2048};
      bins capture_4096 = {4096};
    }
  endgroup

  cg_apb_access access_cg = new();
  cg_build_params params_cg = new();
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic class_e class_of(logic [hmp_pkg::APB_ADDR_WIDTH-1:0] address);
    logic [hmp_pkg::APB_ADDR_WIDTH-1:0] word;
    word = {address[hmp_pkg::APB_ADDR_WIDTH-1:2], 2'b00};
    if (address[1:0] != 2'b00) return CLASS_UNALIGNED;
    if (word < 16'h1000) begin
      case (word) inside
        16'h0000, 16'h0004, 16'h000C, [16'h0018 : 16'h0030], 16'h006C, 16'h0070, 16'h0088,
            16'h008C, 16'h00A0, [16'h00C4 : 16'h00F8], 16'h0114, 16'h0118, 16'h0128, 16'h012C,
            [16'h0180 : 16'h01FC]:
        return CLASS_RO;
        16'h0010: return CLASS_W1C;
        16'h0014, [16'h00A4 : 16'h00C0], [16'h0104 : 16'h0110], 16'h0120, 16'h0124:
        return CLASS_RW;
        16'h0008, 16'h0080, 16'h0100: return CLASS_COMMAND;
        [16'h0040 : 16'h0050], [16'h0060 : 16'h0068], 16'h0084: return CLASS_COMMITTED;
        default: return CLASS_UNMAPPED;
      endcase
    end
    if (word < 16'h2000) begin
      return (32'(word[11:8]) < 2 * MEM_DEPTH && 32'(word[7:2]) < LUT_ENTRIES) ? CLASS_LUT :
          CLASS_UNMAPPED;
    end
    if (word < 16'h2800) begin
      if (word[9:2] == 8'hFF) return CLASS_UNMAPPED;
      return word < 16'h2400 ? CLASS_PULSE1 : CLASS_PULSE2;
    end
    if (word < 16'h3000) return CLASS_UNMAPPED;
    if (word < 16'h4000) begin
      return (word[11:8] < 4'd3 && 32'(word[7:3]) < 8 * MEM_DEPTH) ? CLASS_COEF : CLASS_UNMAPPED;
    end
    if (word < 16'hC000) return 32'(word[13:2]) < CAPTURE_LEN ? CLASS_CAPTURE : CLASS_UNMAPPED;
    if (word < 16'hF000) return CLASS_GRAM;
    return CLASS_UNMAPPED;
  endfunction

  class_e access_class;
  logic params_sampled;

  always_comb begin
    access_class = class_of(paddr);
    if (pwrite && pstrb != 4'hF && access_class != CLASS_UNALIGNED &&
        access_class != CLASS_UNMAPPED) begin
      access_class = CLASS_STROBE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      params_sampled <= 1'b0;
    end else begin
      params_sampled <= 1'b1;
      if (!params_sampled) begin
        params_cg.sample(NUM_CARRIERS, MEM_DEPTH, LUT_ENTRIES, NUM_CPG, CAPTURE_LEN);
      end
      if (psel && penable && pready) begin
        access_cg.sample(int'(access_class) * 2 + int'(pwrite), pslverr);
      end
    end
  end

endmodule

bind hmp_regs hmp_regs_cov #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .MEM_DEPTH(MEM_DEPTH),
    .LUT_ENTRIES(LUT_ENTRIES),
    .NUM_CPG(NUM_CPG),
    .CAPTURE_LEN(CAPTURE_LEN)
) u_regs_cov (
    .clk(clk),
    .rst_n(apb_rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr)
);
