module hmp_gram_fv #(
    parameter int unsigned MEM_DEPTH   = 2,
    parameter int unsigned CAPTURE_LEN = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic abort,
    input hmp_pkg::phase_e cfg_phase,
    input logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_first,
    input logic [hmp_pkg::CAP_ADDR_WIDTH:0] n_last,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] ref_rdata,
    input logic [hmp_pkg::CAP_DATA_WIDTH-1:0] obs_rdata,

    // clients of the array and of the Gram RAM, and the windows
    input logic [2:0] client_enable,
    input logic [1:0] client_ram_enable,
    input logic [1:0] client_ram_write,
    input logic [1:0] window_req,
    input logic [1:0] window_write,
    input logic [1:0][hmp_pkg::GRAM_ADDR_WIDTH-1:0] client_ram_addr,
    input logic [1:0][hmp_pkg::GRAM_DATA_WIDTH-1:0] client_ram_wdata,
    input logic [1:0][hmp_pkg::WIN_ADDR_WIDTH-1:0] window_addr,
    input logic [1:0][31:0] window_wdata
);

  import hmp_pkg::*;

  hmp_phase_if phase (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_adapt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if ref_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if obs_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_mac_if align_mac (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_mac_if solve_mac (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_mac_if lutgen_mac (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) solve_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if #(
      .ADDR_WIDTH(GRAM_ADDR_WIDTH),
      .DATA_WIDTH(GRAM_DATA_WIDTH)
  ) lutgen_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if gram_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if coef_win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign phase.start = start;
  assign phase.abort = abort;
  assign phase.grant = 1'b0;
  assign cfg.phase = cfg_phase;
  assign cfg.n_first = n_first;
  assign cfg.n_last = n_last;
  assign ref_ram.rdata = ref_rdata;
  assign obs_ram.rdata = obs_rdata;

  // Client operands are data. They are left undriven, and no property depends on them.
  assign align_mac.enable = client_enable[0];
  assign solve_mac.enable = client_enable[1];
  assign lutgen_mac.enable = client_enable[2];
  assign solve_ram.enable = client_ram_enable[0];
  assign solve_ram.write = client_ram_write[0];
  assign lutgen_ram.enable = client_ram_enable[1];
  assign lutgen_ram.write = client_ram_write[1];
  assign solve_ram.addr = client_ram_addr[0];
  assign solve_ram.wdata = client_ram_wdata[0];
  assign lutgen_ram.addr = client_ram_addr[1];
  assign lutgen_ram.wdata = client_ram_wdata[1];
  assign gram_win.addr = window_addr[0];
  assign gram_win.wdata = window_wdata[0];
  assign coef_win.addr = window_addr[1];
  assign coef_win.wdata = window_wdata[1];
  assign gram_win.req = window_req[0];
  assign gram_win.write = window_write[0];
  assign coef_win.req = window_req[1];
  assign coef_win.write = window_write[1];

  hmp_gram #(
      .MEM_DEPTH  (MEM_DEPTH),
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_gram (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .cfg(cfg),
      .ref_ram(ref_ram),
      .obs_ram(obs_ram),
      .align_mac(align_mac),
      .solve_mac(solve_mac),
      .lutgen_mac(lutgen_mac),
      .solve_ram(solve_ram),
      .lutgen_ram(lutgen_ram),
      .gram_win(gram_win),
      .coef_win(coef_win)
  );

  // the gram unit's own array issues, result writes and capture reads
  logic own_ram_write;

  assign own_ram_write = u_gram.write_enable || (u_gram.state_q == 3'd4);

  hmp_phase_fv_chk #(
      .USES(4)
  ) u_phase_chk (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .abort(abort),
      .grant(1'b0),
      .done(phase.done),
      .reject(phase.reject),
      .abort_ack(phase.abort_ack),
      .swapped(phase.swapped),
      .idle(u_gram.state_q == 3'd0),
      .uses({u_gram.issue, own_ram_write, ref_ram.enable, obs_ram.enable})
  );

  // The sequencer holds the accumulation phase while the unit owns it, as its proof shows.
  always_comb begin
    if (u_phase_chk.check && u_phase_chk.owner) begin
      assume (cfg_phase == PHASE_ACCUM);
    end
  end

  // The array and the Gram RAM take exactly one client, the one of the running phase.
  logic [3:0] array_client;
  logic [3:0] ram_client;

  assign array_client = {
    (cfg_phase == PHASE_ALIGN) && client_enable[0],
    (cfg_phase == PHASE_SOLVE) && client_enable[1],
    (cfg_phase inside {PHASE_BUILD, PHASE_SWAP}) && client_enable[2],
    (cfg_phase == PHASE_ACCUM) && u_gram.issue
  };
  assign ram_client = {
    (cfg_phase == PHASE_SOLVE) && client_ram_enable[0],
    (cfg_phase inside {PHASE_BUILD, PHASE_SWAP}) && client_ram_enable[1],
    (cfg_phase == PHASE_ACCUM) && own_ram_write,
    (cfg_phase == PHASE_IDLE) && u_gram.ram_enable != '0
  };

  array_single_owner :
  assert property (@(posedge clk) !u_phase_chk.check || ((array_client & (array_client - 1'b1)) == '0));

  array_follows_client :
  assert property (@(posedge clk) !u_phase_chk.check ||
      (u_gram.array_bus.enable == (array_client != '0)));

  ram_single_owner :
  assert property (@(posedge clk) !u_phase_chk.check || ((ram_client & (ram_client - 1'b1)) == '0));

  ram_follows_client :
  assert property (@(posedge clk) !u_phase_chk.check ||
      ((u_gram.ram_enable != '0) == ((ram_client != '0) ||
       ((cfg_phase == PHASE_IDLE) && (u_gram.ram_enable != '0)))));

  // induction helpers
  logic [2:0] state;

  assign state = u_gram.state_q;

  stream_only_in_passes :
  assert property (@(posedge clk) !u_phase_chk.check || !(state inside {3'd0, 3'd2, 3'd4, 3'd5}) ||
      !u_gram.stream_busy);

  abort_seen_acked :
  assert property (@(posedge clk) !u_phase_chk.check || !u_gram.abort_seen_q ||
      (u_phase_chk.abort_wait_q == '0));

endmodule
