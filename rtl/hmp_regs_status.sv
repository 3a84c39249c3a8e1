module hmp_regs_status (
    input logic clk,
    input logic rst_n,

    // register writes
    input logic reg_write,
    input logic reg_accept,
    input logic [hmp_pkg::APB_DATA_WIDTH-1:0] wdata,
    input logic sel_ctrl,
    input logic sel_irq_status,
    input logic sel_irq_enable,

    // events
    input logic out_valid,
    input logic commit_done,
    input logic swap_mark,
    input logic hist_start,
    input logic hist_done,
    input logic [1:0] underflow,
    input logic [hmp_pkg::IRQ_COUNT-1:0] irq_event,

    // counters, stamps and interrupts
    output logic clear_counters,
    output logic [hmp_pkg::STAMP_WIDTH-1:0] sample_count_q,
    output logic [hmp_pkg::STAMP_WIDTH-1:0] sample_count_next,
    output logic [hmp_pkg::STAMP_WIDTH-1:0] commit_stamp_q,
    output logic [hmp_pkg::STAMP_WIDTH-1:0] swap_stamp_q,
    output logic hist_done_q,
    output logic [1:0][hmp_pkg::COUNT_WIDTH-1:0] underflow_count_q,
    output logic [hmp_pkg::IRQ_COUNT-1:0] irq_status_q,
    output logic [hmp_pkg::IRQ_COUNT-1:0] irq_enable_q,
    output logic irq
);

  import hmp_pkg::*;

  localparam logic [COUNT_WIDTH-1:0] COUNT_MAX = '1;

  logic [STAMP_WIDTH-1:0] sample_count_ahead_q;
  logic [IRQ_COUNT-1:0] irq_clear;
  logic [IRQ_COUNT-1:0] irq_status_d;
  logic [IRQ_COUNT-1:0] irq_enable_d;
  logic irq_q;

  // counter clear, registered from the decode so it is high in the completing cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_counters <= 1'b0;
    end else begin
      clear_counters <= reg_accept && sel_ctrl && wdata[CTRL_CLEAR_COUNTERS_BIT];
    end
  end

  // sample counter and stamps
  // A read is decoded a cycle before it completes, so SAMPLE_COUNT reads the next count.
  // The count one pair ahead is kept in a register of its own, so the pair valid, which
  // arrives from the far side of the chip, only selects between two registers. Written as
  // an increment, synthesis would share the adder and run the valid through its carries.
  assign sample_count_next = out_valid ? sample_count_ahead_q : sample_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count_q <= '0;
      sample_count_ahead_q <= STAMP_WIDTH'(LANES);
      commit_stamp_q <= '0;
      swap_stamp_q <= '0;
      hist_done_q <= 1'b0;
    end else begin
      sample_count_q <= sample_count_next;
      if (out_valid) begin
        sample_count_ahead_q <= sample_count_ahead_q + STAMP_WIDTH'(LANES);
      end
      if (commit_done) begin
        commit_stamp_q <= sample_count_q;
      end
      if (swap_mark) begin
        swap_stamp_q <= sample_count_q;
      end
      if (hist_start) begin
        hist_done_q <= 1'b0;
      end else if (hist_done) begin
        hist_done_q <= 1'b1;
      end
    end
  end

  // interrupts
  assign irq_clear = (reg_write && sel_irq_status) ? wdata[IRQ_COUNT-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = (reg_write && sel_irq_enable) ? wdata[IRQ_COUNT-1:0] : irq_enable_q;

  // the line is registered from the next status, so it follows IRQ_STATUS in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q && rst_n;

  // underflow counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      underflow_count_q <= '0;
    end else begin
      for (int carrier = 0; carrier < 2; carrier++) begin
        if (clear_counters) begin
          underflow_count_q[carrier] <= COUNT_WIDTH'(underflow[carrier]);
        end else if (underflow[carrier] && underflow_count_q[carrier] != COUNT_MAX) begin
          underflow_count_q[carrier] <= underflow_count_q[carrier] + 1'b1;
        end
      end
    end
  end

endmodule
