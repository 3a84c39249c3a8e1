module hmp_cfr_cpg_chk #(
    parameter int unsigned NUM_CPG   = 4,
    parameter int unsigned ACK_LIMIT = 130
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic write,
    input logic [hmp_pkg::WIN_ADDR_WIDTH-1:0] addr,
    input logic [31:0] wdata,
    input logic ack,
    input logic accept,
    input logic [NUM_CPG-1:0] reading,
    input logic [NUM_CPG-1:0] write_grant,
    input logic access_write,
    input logic [NUM_CPG-1:0] read_grant,
    input logic [NUM_CPG-1:0] access,
    input logic busy,
    input logic [NUM_CPG-1:0] pending,
    input logic read_pending,
    input logic write_done,
    input logic [$clog2(hmp_pkg::PULSE_TAPS)-1:0] access_tap,
    input logic in_valid,
    input logic in_marked,
    input logic in_start_mark,
    input logic mark_pending,
    input logic out_valid,
    input logic out_mark
);

  default clocking @(posedge clk);
  endclocking

  // The reset leaves start unknown like every other flop, so nothing is checked before the first
  // reset.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
  end

  default disable iff (!rst_n || !reset_seen);

  // copies that took the current write, kept apart from the design
  logic [NUM_CPG-1:0] taken;
  logic [NUM_CPG-1:0] taken_now;
  localparam int unsigned WAIT_WIDTH = $clog2(ACK_LIMIT) + 1;

  logic [WAIT_WIDTH-1:0] wait_count;

  assign taken_now = accept ? '0 : taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
      wait_count <= '0;
    end else begin
      taken <= taken_now | (write_grant & {NUM_CPG{access_write}});
      wait_count <= (req && !ack) ? wait_count + 1'b1 : '0;
    end
  end

  // window handshake
  a_req_held :
  assert property (req && !ack |=> req && $stable(write) && $stable(addr) && $stable(wdata));

  // address, data and direction are taken from the cycle before req rises
  a_request_ahead :
  assert property ($rose(req) |-> $stable(write) && $stable(addr) && $stable(wdata));

  // the grants use the registered direction
  a_direction_copy :
  assert property (req |-> access_write == write);

  // a new request ORs its grants into an empty state
  a_idle_clear :
  assert property (!busy |-> (pending == '0) && !read_pending);

  a_access_grants :
  assert property (access == (write_grant | read_grant));

  // the written flag is set from the tap of the request that has just finished
  a_done_tap_held :
  assert property (write_done |-> busy && $stable(access_tap));

  a_ack_with_req :
  assert property (ack |-> req);

  a_ack_in_time :
  assert property (wait_count < WAIT_WIDTH'(ACK_LIMIT));

  // every copy takes a write exactly once before the ack
  a_write_once :
  assert property (((write_grant & {NUM_CPG{access_write}}) & taken_now) == '0);

  a_write_complete :
  assert property (ack && write |-> (taken == '1));

  a_grant_idle :
  assert property (((write_grant | read_grant) & reading) == '0);

  a_read_single_copy :
  assert property ($onehot0(read_grant));

  a_no_access_when_idle :
  assert property (!req |-> (write_grant == '0) && (read_grant == '0));

  // stream: the valid and mark ages rely on both of these
  logic valid_seen;

  always_ff @(posedge clk) begin
    valid_seen <= rst_n && (valid_seen || in_valid);
  end

  a_valid_stays :
  assert property (valid_seen |-> in_valid);

  a_one_mark_in_flight :
  assert property (in_marked |-> !mark_pending);

  a_mark_valid :
  assert property (out_mark |-> out_valid);

  // the table flips on the start mark, so it must come exactly one clock ahead of the marked pair
  logic start_mark_q;

  always_ff @(posedge clk) begin
    start_mark_q <= rst_n && in_start_mark;
  end

  a_start_mark_ahead :
  assert property (in_marked == start_mark_q);

endmodule

bind hmp_cfr_cpg hmp_cfr_cpg_chk #(
    .NUM_CPG(NUM_CPG)
) u_cpg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(pulse_win.req),
    .write(pulse_win.write),
    .addr(pulse_win.addr),
    .wdata(pulse_win.wdata),
    .ack(pulse_win.ack),
    .accept(accept),
    .reading(reading),
    .write_grant(write_grant),
    .access_write(request_write),
    .read_grant(read_grant),
    .access(access),
    .busy(request_busy),
    .pending(pending),
    .read_pending(read_pending),
    .write_done(write_done),
    .access_tap(access_tap),
    .in_valid(pulse.valid),
    .in_marked(marked),
    .in_start_mark(pulse.start_mark),
    .mark_pending(mark_pending),
    .out_valid(out.valid),
    .out_mark(out.mark)
);
