module tb_solve_ram_model (
    input logic clk,
    input logic rst_n,
    hmp_ram_port_if.slave solve_ram,
    hmp_ram_port_if.slave lutgen_ram,

    // backdoor for the testbench, used while both units are idle
    input logic host_write,
    input logic [hmp_pkg::GRAM_ADDR_WIDTH-1:0] host_addr,
    input logic [hmp_pkg::GRAM_DATA_WIDTH-1:0] host_wdata,
    output logic [hmp_pkg::GRAM_DATA_WIDTH-1:0] host_rdata,
    output logic both_enabled
);

  import hmp_pkg::*;

  logic [GRAM_DATA_WIDTH-1:0] words[GRAM_WORDS];
  logic [GRAM_DATA_WIDTH-1:0] read_q[RAM_READ_LATENCY];
  logic enable;
  logic write;
  logic [GRAM_ADDR_WIDTH-1:0] addr;
  logic [GRAM_DATA_WIDTH-1:0] wdata;

  assign both_enabled = solve_ram.enable && lutgen_ram.enable;
  assign enable = solve_ram.enable || lutgen_ram.enable;
  assign write = solve_ram.enable ? solve_ram.write : lutgen_ram.write;
  assign addr = solve_ram.enable ? solve_ram.addr : lutgen_ram.addr;
  assign wdata = solve_ram.enable ? solve_ram.wdata : lutgen_ram.wdata;

  // Unread cycles return an unknown-looking pattern, so a unit that samples the data in
  // the wrong cycle fails the comparison.
  always_ff @(posedge clk) begin
    if (host_write) begin
      words[host_addr] <= host_wdata;
    end else if (enable && write) begin
      words[addr] <= wdata;
    end
    read_q[0] <= (enable && !write) ? words[addr] : {GRAM_DATA_WIDTH / 4{4'hA}};
    for (int stage = 1; stage < RAM_READ_LATENCY; stage++) begin
      read_q[stage] <= read_q[stage-1];
    end
  end

  assign host_rdata = words[host_addr];
  assign solve_ram.rdata = read_q[RAM_READ_LATENCY-1];
  assign lutgen_ram.rdata = read_q[RAM_READ_LATENCY-1];

  logic unused_reset;
  assign unused_reset = rst_n;

endmodule
