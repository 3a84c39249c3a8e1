module hmp_lut_array_fv #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned WIDTH = 2,
    localparam int unsigned INDEX_WIDTH = $clog2(ENTRIES),
    localparam int unsigned HALF_INDEX_WIDTH = INDEX_WIDTH - 1
) (
    input logic rst_n_next,
    input logic write_enable_next,
    input logic [INDEX_WIDTH-1:0] write_index_next,
    input logic [WIDTH-1:0] write_data_next,
    input logic copy_next,
    input logic [1:0][HALF_INDEX_WIDTH-1:0] even_index_next,
    input logic [1:0][HALF_INDEX_WIDTH-1:0] odd_index_next
);

  // The latches and clock gates run on both clock phases, so the proof steps on a global
  // clock and clk toggles on every step.
  (* gclk *)logic global_clk;
  logic clk = 1'b0;

  always_ff @(posedge global_clk) begin
    clk <= !clk;
  end

  // inputs come from flops on clk, as in the predistorter
  logic rst_n = 1'b0;
  logic write_enable;
  logic [INDEX_WIDTH-1:0] write_index;
  logic [WIDTH-1:0] write_data;
  logic copy;
  logic [1:0][HALF_INDEX_WIDTH-1:0] even_index;
  logic [1:0][HALF_INDEX_WIDTH-1:0] odd_index;
  logic [1:0][WIDTH-1:0] even_data;
  logic [1:0][WIDTH-1:0] odd_data;

  always_ff @(posedge clk) begin
    rst_n <= rst_n_next;
    write_enable <= write_enable_next;
    write_index <= write_index_next;
    write_data <= write_data_next;
    copy <= copy_next;
    even_index <= even_index_next;
    odd_index <= odd_index_next;
  end

  hmp_lut_array #(
      .ENTRIES(ENTRIES),
      .WIDTH(WIDTH),
      .READ_PORTS(2),
      .RESET_LEAVES(2)
  ) u_lut (
      .clk(clk),
      .rst_n(rst_n),
      .latch_rst_n({2{rst_n}}),
      .write_enable(write_enable),
      .write_index(write_index),
      .write_data(write_data),
      .copy(copy),
      .even_index(even_index),
      .odd_index(odd_index),
      .even_data(even_data),
      .odd_data(odd_data)
  );

  // the predistorter never writes in a copy cycle, as its own proof shows
  always_comb begin
    assume (!(write_enable && copy));
  end

  // banks as sampled at every rising edge, with the inputs of the cycle that the edge ends
  logic [ENTRIES-1:0][WIDTH-1:0] shadow;
  logic [ENTRIES-1:0][WIDTH-1:0] active;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_bank
    assign shadow[entry] = u_lut.shadow[entry];
    if ((entry % 2) == 0) begin : g_even
      assign active[entry] = u_lut.active_even[entry/2];
    end else begin : g_odd
      assign active[entry] = u_lut.active_odd[entry/2];
    end
  end

  logic edges_q = 1'b0;
  logic reset_edge_q;
  logic [ENTRIES-1:0][WIDTH-1:0] active_q;
  logic [ENTRIES-1:0][WIDTH-1:0] active_prev_q;
  logic [ENTRIES-1:0][WIDTH-1:0] shadow_q;
  logic [ENTRIES-1:0][WIDTH-1:0] shadow_prev_q;
  logic copy_q;
  logic write_q;
  logic write_prev_q;
  logic [INDEX_WIDTH-1:0] write_index_q;
  logic [INDEX_WIDTH-1:0] write_index_prev_q;
  logic [1:0][WIDTH-1:0] read_even_q;
  logic [1:0][WIDTH-1:0] read_odd_q;
  logic [1:0][HALF_INDEX_WIDTH-1:0] even_index_q;
  logic [1:0][HALF_INDEX_WIDTH-1:0] odd_index_q;
  logic [2:0] reset_seen_q = 3'b000;

  always_ff @(posedge clk) begin
    edges_q <= 1'b1;
    reset_seen_q <= {reset_seen_q[1:0], reset_seen_q[0] || !rst_n};
    reset_edge_q <= !rst_n;
    active_q <= active;
    active_prev_q <= active_q;
    shadow_q <= shadow;
    shadow_prev_q <= shadow_q;
    copy_q <= copy;
    write_q <= write_enable;
    write_prev_q <= write_q;
    write_index_q <= write_index;
    write_index_prev_q <= write_index_q;
    read_even_q <= even_data;
    read_odd_q <= odd_data;
    even_index_q <= even_index;
    odd_index_q <= odd_index;
  end

  // Checked at a rising edge on the values sampled there, once two edges have passed since
  // the first reset, because the latches start from arbitrary values.
  logic check;

  assign check = clk && (reset_seen_q == 3'b111) && !reset_edge_q;

  always_comb begin
    if (check) begin
      // the active bank changes only in a copy cycle, to the shadow bank of that cycle
      active_stable : assert (copy_q || (active_q == active_prev_q));
      copy_takes_shadow : assert (!copy_q || (active_q == shadow_q));

      // a shadow entry changes only in the cycle after its write, to the written word
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!(write_prev_q && (32'(write_index_prev_q) == entry))) begin
          assert (shadow_q[entry] == shadow_prev_q[entry]);
        end
      end

      // reads return the active entries
      for (int port = 0; port < 2; port++) begin
        assert (read_even_q[port] == active_q[2*even_index_q[port]]);
        assert (read_odd_q[port] == active_q[2*odd_index_q[port]+1]);
      end
    end
  end

endmodule
