module hmp_regs_apb #(
    parameter  int unsigned MEM_DEPTH   = 4,
    parameter  int unsigned LUT_ENTRIES = 32,
    localparam int unsigned READ_GROUPS = 8,
    localparam int unsigned READ_WORDS  = 16
) (
    input logic clk,
    input logic rst_n,

    // apb4
    input logic [hmp_pkg::APB_ADDR_WIDTH-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [hmp_pkg::APB_DATA_WIDTH-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // registered request and its decode
    output logic [hmp_pkg::APB_ADDR_WIDTH-1:0] addr_q,
    output logic write_q,
    output logic [hmp_pkg::APB_DATA_WIDTH-1:0] wdata_q,
    output logic [READ_GROUPS-1:0] read_group_q,
    output logic [READ_WORDS-1:0] read_word_q,
    output logic bin_space,
    output logic [hmp_pkg::APB_ADDR_WIDTH-1:0] reg_offset,
    output logic reg_accept,
    output logic reg_write,

    // answers of the register groups
    input logic reg_refused,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] reg_rdata,
    input logic swap_write,
    input logic commit_busy,
    input logic adapt_active,

    // windows
    hmp_win_if.master lut_win,
    hmp_win_if.master pulse1_win,
    hmp_win_if.master pulse2_win,
    output logic swap_request,
    input logic swap_ack,
    input logic adapt_win_space,
    input logic adapt_win_refused,
    output logic adapt_win_request,
    input logic adapt_win_ack,
    input logic adapt_win_err,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] adapt_win_rdata
);

  import hmp_pkg::*;

  localparam int unsigned BRANCHES = 2 * MEM_DEPTH;
  localparam int unsigned DATA_WIDTH = APB_DATA_WIDTH;
  localparam int unsigned TAP_WIDTH = 8;
  localparam logic [3:0] FULL_STROBE = 4'b1111;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_HELD,
    APB_DONE
  } apb_state_e;

  typedef enum logic [2:0] {
    TARGET_LUT,
    TARGET_PULSE1,
    TARGET_PULSE2,
    TARGET_SWAP,
    TARGET_ADAPT
  } target_e;

  apb_state_e apb_state_q;
  target_e target_q;
  target_e target_next;
  logic request_clk;
  logic capture;
  logic [3:0] strobe_q;
  logic error_q;
  logic [DATA_WIDTH-1:0] rdata_q;
  logic aligned;
  logic strobe_ok;
  logic lut_space;
  logic pulse_space;
  logic pulse_stage;
  logic [TAP_WIDTH-1:0] pulse_tap;
  logic [3:0] lut_branch;
  logic [5:0] lut_entry;
  logic lut_mapped;
  logic reg_space;
  logic decoding;
  logic held_target;
  logic lut_request;
  logic pulse1_request;
  logic pulse2_request;
  logic local_error;
  logic held_ack;
  logic held_error;
  logic [DATA_WIDTH-1:0] held_rdata;

  // the request is taken from the setup phase, so penable is not needed
  logic unused_inputs;
  assign unused_inputs = ^{pprot, penable};

  // request register, loaded in the setup phase
  assign capture = (apb_state_q == APB_IDLE) && psel;

  hmp_clock_gate u_request_gate (
      .clk(clk),
      .enable(capture),
      .gated_clk(request_clk)
  );

  always_ff @(posedge request_clk) begin
    addr_q   <= paddr;
    write_q  <= pwrite;
    wdata_q  <= pwdata;
    strobe_q <= pstrb;
  end

  // Read selects are decoded from the setup-phase address, so the read multiplexer in the
  // decode cycle is a flat and-or. A register at offset a is selected by group a[8:6] and
  // word a[5:2], and a misaligned or unmapped address selects nothing.
  always_ff @(posedge request_clk) begin
    for (int group = 0; group < READ_GROUPS; group++) begin
      read_group_q[group] <= (paddr[15:9] == '0) && (paddr[1:0] == 2'b00) &&
          (paddr[8:6] == 3'(group));
    end
    for (int word = 0; word < READ_WORDS; word++) begin
      read_word_q[word] <= paddr[5:2] == 4'(word);
    end
  end

  // address regions
  assign aligned = addr_q[1:0] == 2'b00;
  assign strobe_ok = strobe_q == FULL_STROBE;
  assign reg_space = addr_q[15:12] == 4'h0;
  assign lut_space = addr_q[15:12] == 4'h1;
  assign pulse_space = addr_q[15:11] == 5'b00100;
  assign pulse_stage = addr_q[10];
  assign pulse_tap = addr_q[9:2];
  assign lut_branch = addr_q[11:8];
  assign lut_entry = addr_q[7:2];
  assign lut_mapped = (32'(lut_branch) < BRANCHES) && (32'(lut_entry) < LUT_ENTRIES);
  assign reg_offset = {4'h0, addr_q[11:2], 2'b00};
  assign bin_space = addr_q[11:7] == 5'b00011;

  always_comb begin
    local_error = 1'b1;
    if (!aligned || (write_q && !strobe_ok)) begin
      local_error = 1'b1;
    end else if (reg_space) begin
      local_error = reg_refused;
    end else if (lut_space) begin
      local_error = !write_q || !lut_mapped || adapt_active;
    end else if (pulse_space) begin
      local_error = (pulse_tap == TAP_WIDTH'(PULSE_TAPS)) || (write_q && commit_busy);
    end else if (adapt_win_space) begin
      local_error = adapt_win_refused;
    end
  end

  // decode in the cycle after the setup phase, answer in the next, or hold for the owner
  assign decoding   = apb_state_q == APB_DECODE;
  assign reg_accept = decoding && !local_error && write_q && reg_space;

  always_comb begin
    held_target = !local_error;
    target_next = TARGET_LUT;
    if (lut_space) begin
      target_next = TARGET_LUT;
    end else if (pulse_space) begin
      target_next = pulse_stage ? TARGET_PULSE2 : TARGET_PULSE1;
    end else if (adapt_win_space) begin
      target_next = TARGET_ADAPT;
    end else if (reg_space && swap_write) begin
      target_next = TARGET_SWAP;
    end else begin
      held_target = 1'b0;
    end
  end

  assign lut_request = (apb_state_q == APB_HELD) && (target_q == TARGET_LUT);
  assign pulse1_request = (apb_state_q == APB_HELD) && (target_q == TARGET_PULSE1);
  assign pulse2_request = (apb_state_q == APB_HELD) && (target_q == TARGET_PULSE2);
  assign swap_request = (apb_state_q == APB_HELD) && (target_q == TARGET_SWAP);
  assign adapt_win_request = (apb_state_q == APB_HELD) && (target_q == TARGET_ADAPT);

  assign lut_win.req = lut_request;
  assign lut_win.write = write_q;
  assign lut_win.addr = WIN_ADDR_WIDTH'({lut_branch, lut_entry});
  assign lut_win.wdata = wdata_q;
  assign pulse1_win.req = pulse1_request;
  assign pulse1_win.write = write_q;
  assign pulse1_win.addr = WIN_ADDR_WIDTH'(pulse_tap);
  assign pulse1_win.wdata = wdata_q;
  assign pulse2_win.req = pulse2_request;
  assign pulse2_win.write = write_q;
  assign pulse2_win.addr = WIN_ADDR_WIDTH'(pulse_tap);
  assign pulse2_win.wdata = wdata_q;

  always_comb begin
    held_ack   = 1'b0;
    held_error = 1'b0;
    held_rdata = '0;
    unique case (target_q)
      TARGET_LUT: begin
        held_ack   = lut_win.ack;
        held_error = lut_win.err;
        held_rdata = lut_win.rdata;
      end
      TARGET_PULSE1: begin
        held_ack   = pulse1_win.ack;
        held_error = pulse1_win.err;
        held_rdata = pulse1_win.rdata;
      end
      TARGET_PULSE2: begin
        held_ack   = pulse2_win.ack;
        held_error = pulse2_win.err;
        held_rdata = pulse2_win.rdata;
      end
      TARGET_SWAP: begin
        held_ack = swap_ack;
      end
      TARGET_ADAPT: begin
        held_ack   = adapt_win_ack;
        held_error = adapt_win_err;
        held_rdata = adapt_win_rdata;
      end
      default: held_ack = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      target_q <= TARGET_LUT;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      rdata_q <= '0;
      unique case (apb_state_q)
        APB_IDLE: begin
          if (psel) begin
            apb_state_q <= APB_DECODE;
          end
        end
        APB_DECODE: begin
          error_q  <= local_error;
          target_q <= target_next;
          if (held_target) begin
            apb_state_q <= APB_HELD;
          end else begin
            apb_state_q <= APB_DONE;
          end
          // a window or refused read selects no register, so it loads zero
          if (!write_q) begin
            rdata_q <= reg_rdata;
          end
        end
        APB_HELD: begin
          if (held_ack) begin
            apb_state_q <= APB_DONE;
            error_q <= held_error;
            if (!held_error && !write_q) begin
              rdata_q <= held_rdata;
            end
          end
        end
        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  // the ports show reset values in every cycle of the unit's reset
  assign pready = (apb_state_q == APB_DONE) && rst_n;
  assign pslverr = pready && error_q;
  assign prdata = rst_n ? rdata_q : '0;
  assign reg_write = (apb_state_q == APB_DONE) && !error_q && write_q && reg_space;

endmodule
