module hmp_solve_issue
  import hmp_pkg::*;
  import hmp_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // schedule position
    input state_e state,
    input index_t row,
    input index_t group,
    input index_t inner,
    input logic   first,
    input logic   last,
    input logic   slot_b,
    input logic   emit,
    input logic   commit,

    // words of the diagonal entries of row, group and inner
    input addr_t row_base,
    input addr_t group_base,
    input addr_t inner_base,

    // exponents and windows
    input shift_t scale_shift,
    input shift_t scale_cross_shift,
    input shift_t output_shift,
    input logic [EXP_WIDTH-1:0] current_exp,
    input logic [WINDOW_WIDTH-1:0] forward_window,
    input logic [WINDOW_WIDTH-1:0] back_window,

    // single words
    input logic exp_write,
    input logic [EXP_WIDTH-1:0] pivot_exp,
    input logic exp_read,
    input logic [MANT_WIDTH-1:0] recip_result,
    input logic [MANT_WIDTH-1:0] scaled_pivot,

    // results
    input logic write_now,
    input addr_t result_addr,
    input logic [GRAM_DATA_WIDTH-1:0] result_wdata,

    hmp_ram_port_if.master gram_ram,

    // slot tags, registered with the read
    output logic a_slot,
    output logic a_capture,
    output product_t b_slot,
    output logic writing
);

  localparam int unsigned COEF_BASE = GRAM_VEC_BASE;
  localparam int unsigned NEW_BASE = GRAM_VEC_BASE + VEC_NEW * 32;
  localparam int unsigned LS_BASE = GRAM_VEC_BASE + VEC_LS * 32;

  product_t product;
  addr_t a_addr;
  addr_t b_addr;
  logic a_take;
  logic b_read;
  addr_t ls_base;
  addr_t new_base;
  addr_t row_entry;

  logic ram_enable_q;
  logic ram_write_q;
  addr_t ram_addr_q;
  logic [GRAM_DATA_WIDTH-1:0] ram_wdata_q;
  logic a_slot_q;
  logic a_capture_q;
  logic b_valid_q;
  product_t b_fields_q;
  product_t b_slot_q;

  // Coefficients are formed twice, first into staging words to check their range and then
  // into c_ls and c_new, so that a COEF_RANGE reject leaves every vector as it was.
  assign ls_base   = commit ? addr_t'(LS_BASE) : addr_t'(STAGE_LS_BASE);
  assign new_base  = commit ? addr_t'(NEW_BASE) : addr_t'(STAGE_NEW_BASE);

  // entry (row, group)
  assign row_entry = row_base + addr_t'(group) - addr_t'(row);

  // product of the current slot
  always_comb begin
    index_t column;
    product = '0;
    product.valid = 1'b1;
    product.first = first;
    product.last = last;
    product.op = MAC_MUL;
    product.a_field = A_COMPLEX;
    product.b_source = B_ONE;
    product.post.dest = DEST_RAM;
    a_addr = '0;
    b_addr = '0;
    a_take = 1'b0;
    column = row + 1'b1 + inner;
    case (state)
      SCALE: begin
        a_addr = row_entry;
        product.auto_window = 1'b1;
        product.b_source = (row == group) ? B_LOADED : B_ONE;
        product.post.shift = scale_shift;
        product.post.width = WIDTH_MATRIX;
        product.post.addr = row_entry;
      end
      SCALE_CROSS: begin
        a_addr = addr_t'(CROSS_BASE) + addr_t'(group);
        product.auto_window = 1'b1;
        product.post.shift = scale_cross_shift;
        product.post.width = WIDTH_VECTOR;
        product.post.addr = a_addr;
        product.post.track = TRACK_CROSS;
      end
      COLUMN: begin
        a_addr = group_base;
        b_addr = group_base + addr_t'(row) - addr_t'(group);
        product.op = MAC_MUL_CONJ;
        product.a_field = A_REAL_Q;
        product.b_source = B_COMPLEX;
        product.negate = 1'b1;
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC);
        product.post.width = WIDTH_MATRIX;
        product.post.addr = addr_t'(COLUMN_BASE) + addr_t'(group);
      end
      PIVOT: begin
        if (last) begin
          a_addr = row_base;
          a_take = 1'b1;
          product.a_field = A_REAL_I;
        end else begin
          a_addr = addr_t'(COLUMN_BASE) + addr_t'(inner);
          b_addr = inner_base + addr_t'(row) - addr_t'(inner);
          product.b_source = B_COMPLEX;
        end
        product.post.dest = DEST_PIVOT;
      end
      ROW: begin
        if (last) begin
          a_addr = row_entry;
        end else begin
          a_addr = addr_t'(COLUMN_BASE) + addr_t'(inner);
          b_addr = inner_base + addr_t'(group) - addr_t'(inner);
          product.b_source = B_COMPLEX;
        end
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC) - SHIFT_WIDTH'(current_exp);
        product.post.width = WIDTH_MATRIX;
        product.post.addr  = row_entry;
      end
      FORWARD: begin
        product.op = MAC_MUL_CONJ;
        product.window = forward_window;
        if (last) begin
          a_addr = addr_t'(CROSS_BASE) + addr_t'(row);
        end else begin
          a_addr = addr_t'(PSI_BASE) + addr_t'(inner);
          b_addr = inner_base + addr_t'(row) - addr_t'(inner);
          product.b_source = B_COMPLEX;
          product.negate = 1'b1;
        end
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC) - SHIFT_WIDTH'(current_exp);
        product.post.width = WIDTH_VECTOR;
        product.post.addr  = addr_t'(CROSS_BASE) + addr_t'(row);
        product.post.track = TRACK_ZETA;
      end
      PSI: begin
        a_addr = addr_t'(CROSS_BASE) + addr_t'(row);
        b_addr = row_base;
        product.auto_window = 1'b1;
        product.b_source = B_REAL_Q;
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC);
        product.post.width = WIDTH_VECTOR;
        product.post.addr = addr_t'(PSI_BASE) + addr_t'(row);
        product.post.track = TRACK_PSI;
      end
      BACK: begin
        product.window = back_window;
        if (last) begin
          a_addr = addr_t'(CROSS_BASE) + addr_t'(row);
        end else begin
          a_addr = addr_t'(SOLUTION_BASE) + addr_t'(column);
          b_addr = row_base + addr_t'(inner) + addr_t'(1);
          product.b_source = B_COMPLEX;
          product.negate = 1'b1;
        end
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC);
        product.post.width = WIDTH_VECTOR;
        product.post.addr  = addr_t'(TEMP_WORD);
      end
      SOLUTION: begin
        a_addr = addr_t'(TEMP_WORD);
        b_addr = row_base;
        product.auto_window = 1'b1;
        product.b_source = B_REAL_Q;
        product.post.shift = SHIFT_WIDTH'(MANT_FRAC) - SHIFT_WIDTH'(current_exp);
        product.post.width = WIDTH_VECTOR;
        product.post.addr = addr_t'(SOLUTION_BASE) + addr_t'(row);
        product.post.track = TRACK_SOLUTION;
      end
      OUTPUT: begin
        a_addr = addr_t'(SOLUTION_BASE) + addr_t'(group);
        product.auto_window = 1'b1;
        product.post.shift = output_shift;
        product.post.width = WIDTH_COEF;
        product.post.addr = ls_base + addr_t'(group);
      end
      UPDATE: begin
        product.a_field = A_COEF;
        if (last) begin
          a_addr = addr_t'(COEF_BASE) + addr_t'(group);
          product.b_source = B_UNIT15;
        end else begin
          a_addr = (inner == '0) ? ls_base + addr_t'(group) : addr_t'(COEF_BASE) + addr_t'(group);
          product.b_source = B_MU;
          product.negate = inner != '0;
        end
        product.post.shift = SHIFT_WIDTH'(MU_FRAC);
        product.post.width = WIDTH_COEF;
        product.post.floor = 1'b1;
        product.post.addr  = new_base + addr_t'(group);
      end
      default: ;
    endcase
    b_read = (product.b_source == B_COMPLEX) || (product.b_source == B_REAL_Q);
  end

  // ram port and slot tags
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ram_enable_q <= 1'b0;
      ram_write_q <= 1'b0;
      a_slot_q <= 1'b0;
      a_capture_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      ram_enable_q <= 1'b0;
      ram_write_q <= 1'b0;
      a_slot_q <= 1'b0;
      a_capture_q <= 1'b0;
      b_valid_q <= 1'b0;
      if (write_now) begin
        ram_enable_q <= 1'b1;
        ram_write_q  <= 1'b1;
        ram_addr_q   <= result_addr;
        ram_wdata_q  <= result_wdata;
      end else if (exp_write) begin
        ram_enable_q <= 1'b1;
        ram_write_q  <= 1'b1;
        ram_addr_q   <= addr_t'(ROW_EXP_BASE) + addr_t'(row);
        ram_wdata_q  <= GRAM_DATA_WIDTH'(pivot_exp);
      end else if (exp_read) begin
        ram_enable_q <= 1'b1;
        ram_addr_q   <= addr_t'(ROW_EXP_BASE) + addr_t'(row);
      end else if (state == DIAG_WRITE) begin
        ram_enable_q <= 1'b1;
        ram_write_q  <= 1'b1;
        ram_addr_q   <= row_base;
        ram_wdata_q  <= {FIELD_WIDTH'(signed'(recip_result)), FIELD_WIDTH'(signed'(scaled_pivot))};
      end else if (state == SCAN_DIAG) begin
        ram_enable_q <= 1'b1;
        ram_addr_q   <= group_base;
      end else if (state == SCAN_CROSS) begin
        ram_enable_q <= 1'b1;
        ram_addr_q   <= addr_t'(CROSS_BASE) + addr_t'(group);
      end else if (emit && !slot_b) begin
        ram_enable_q <= 1'b1;
        ram_addr_q <= a_addr;
        a_slot_q <= 1'b1;
        a_capture_q <= a_take;
      end else if (emit) begin
        ram_enable_q <= b_read;
        ram_addr_q <= b_addr;
        b_valid_q <= 1'b1;
      end
    end
  end

  // slot b fields, read only behind the valid
  always_ff @(posedge clk) begin
    b_fields_q <= product;
  end

  always_comb begin
    b_slot_q = b_fields_q;
    b_slot_q.valid = b_valid_q;
  end

  assign gram_ram.enable = ram_enable_q;
  assign gram_ram.write = ram_write_q;
  assign gram_ram.addr = ram_addr_q;
  assign gram_ram.wdata = ram_wdata_q;

  assign a_slot = a_slot_q;
  assign a_capture = a_capture_q;
  assign b_slot = b_slot_q;
  assign writing = ram_write_q;

endmodule
