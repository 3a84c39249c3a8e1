module hmp_lut_array #(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned WIDTH = 2 * hmp_pkg::LUT_WIDTH,
    parameter int unsigned READ_PORTS = hmp_pkg::LANES,
    parameter int unsigned RESET_LEAVES = 1,
    localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES),
    localparam int unsigned HALF_ENTRIES = ENTRIES / 2,
    localparam int unsigned HALF_INDEX_WIDTH = INDEX_WIDTH - 1
) (
    input logic clk,
    input logic rst_n,
    input logic [RESET_LEAVES-1:0] latch_rst_n,

    // shadow write, one entry per cycle
    input logic write_enable,
    input logic [INDEX_WIDTH-1:0] write_index,
    input logic [WIDTH-1:0] write_data,

    // whole-bank copy into the active bank
    input logic copy,

    // active reads
    input logic [READ_PORTS-1:0][HALF_INDEX_WIDTH-1:0] even_index,
    input logic [READ_PORTS-1:0][HALF_INDEX_WIDTH-1:0] odd_index,
    output logic [READ_PORTS-1:0][WIDTH-1:0] even_data,
    output logic [READ_PORTS-1:0][WIDTH-1:0] odd_data
);

  // one registered copy of the write data per group of entries
  localparam int unsigned COPY_ENTRIES = 32;
  localparam int unsigned COPIES = (ENTRIES + COPY_ENTRIES - 1) / COPY_ENTRIES;

  logic [COPIES-1:0][WIDTH-1:0] write_data_q;
  logic [ENTRIES-1:0][WIDTH-1:0] shadow;
  logic [HALF_ENTRIES-1:0][WIDTH-1:0] active_even;
  logic [HALF_ENTRIES-1:0][WIDTH-1:0] active_odd;
  logic clk_n;
  logic copy_clk;

  if ((ENTRIES < 4) || ((1 << INDEX_WIDTH) != ENTRIES)) begin : g_entries_check
    $error("hmp_lut_array: ENTRIES must be a power of two of at least 4");
  end

  if ((RESET_LEAVES < 1) || (RESET_LEAVES > ENTRIES)) begin : g_leaves_check
    $error("hmp_lut_array: RESET_LEAVES must be 1 to ENTRIES");
  end

  // Write data is registered on the rising edge and the gated latch is open in the
  // following high phase, so the latch input never moves while its gate is open. Every
  // group of up to 32 entries has its own kept copy, placed beside its latches, because the
  // latch input has only the high phase, and one register shared by every branch would
  // drive a latch of every entry in the unit.
  for (genvar group = 0; group < COPIES; group++) begin : g_write_data
    hmp_keep_reg #(
        .WIDTH(WIDTH)
    ) u_write_data (
        .clk(clk),
        .d  (write_data),
        .q  (write_data_q[group])
    );
  end

  // Every latch clears while its reset leaf is low, with its gate closed. The shadow and
  // active latches of one entry share a leaf.

  // shadow bank
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_shadow
    logic write_clk;

    hmp_clock_gate u_write_gate (
        .clk(clk),
        .enable(write_enable && (write_index == INDEX_WIDTH'(entry))),
        .gated_clk(write_clk)
    );

    hmp_latch #(
        .WIDTH(WIDTH)
    ) u_latch (
        .gate(write_clk),
        .rst_n(latch_rst_n[entry*RESET_LEAVES/ENTRIES]),
        .d(write_data_q[entry/COPY_ENTRIES]),
        .q(shadow[entry])
    );
  end

  // The copy latches are open in the low phase of the cycle in which copy is high, so the
  // new bank is settled at the next rising edge and no read is sampled while it changes.
  // write_enable must be low in that cycle, or a shadow latch would open at the edge where
  // the copy latches close. Reset blocks the copy, because copy is unknown until the first
  // reset edge.
  assign clk_n = ~clk;

  hmp_clock_gate u_copy_gate (
      .clk(clk_n),
      .enable(copy && rst_n),
      .gated_clk(copy_clk)
  );

  // active bank, split by entry parity
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_active
    logic [WIDTH-1:0] value;

    hmp_latch #(
        .WIDTH(WIDTH)
    ) u_latch (
        .gate(copy_clk),
        .rst_n(latch_rst_n[entry*RESET_LEAVES/ENTRIES]),
        .d(shadow[entry]),
        .q(value)
    );

    if ((entry % 2) == 0) begin : g_even
      assign active_even[entry/2] = value;
    end else begin : g_odd
      assign active_odd[entry/2] = value;
    end
  end

  // Read multiplexers as a decoded and-or, which maps to smaller cells than a tree of
  // four-input multiplexers.
  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read
    always_comb begin
      even_data[port] = '0;
      odd_data[port]  = '0;
      for (int pair = 0; pair < HALF_ENTRIES; pair++) begin
        even_data[port] |= active_even[pair] & {WIDTH{even_index[port] == HALF_INDEX_WIDTH'(pair)}};
        odd_data[port] |= active_odd[pair] & {WIDTH{odd_index[port] == HALF_INDEX_WIDTH'(pair)}};
      end
    end
  end

endmodule
