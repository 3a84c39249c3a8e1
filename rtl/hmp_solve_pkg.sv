package hmp_solve_pkg;

  // working formats
  localparam int unsigned MANT_WIDTH = 33;
  localparam int unsigned MANT_FRAC = 30;
  localparam int unsigned FIELD_WIDTH = 48;
  localparam int unsigned COEF_FIELD_WIDTH = 32;
  localparam int unsigned WIDE_WIDTH = 80;
  localparam int unsigned SHIFT_WIDTH = 8;
  localparam int unsigned WINDOW_WIDTH = 5;
  localparam int unsigned LENGTH_WIDTH = 6;
  localparam int unsigned PIECE_WIDTH = 16;
  localparam int unsigned EXP_WIDTH = 5;
  localparam int unsigned INDEX_WIDTH = 6;

  // work words of the Gram RAM
  localparam int unsigned CROSS_BASE = 528;
  localparam int unsigned COLUMN_BASE = 656;
  localparam int unsigned PSI_BASE = 688;
  localparam int unsigned SOLUTION_BASE = 720;
  localparam int unsigned TEMP_WORD = 752;
  localparam int unsigned STAGE_LS_BASE = 768;
  localparam int unsigned STAGE_NEW_BASE = 800;
  localparam int unsigned ROW_EXP_BASE = 832;

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [hmp_pkg::GRAM_ADDR_WIDTH-1:0] addr_t;
  typedef logic signed [SHIFT_WIDTH-1:0] shift_t;

  typedef enum logic [4:0] {
    IDLE,
    SCAN_DIAG,
    SCAN_CROSS,
    SCALE,
    SCALE_CROSS,
    COLUMN,
    PIVOT,
    CHECK,
    NORMALIZE,
    NORMALIZE_WAIT,
    RECIPROCAL,
    DIAG_WRITE,
    ROW,
    EXPONENT,
    FORWARD,
    PSI,
    BACK,
    SOLUTION,
    OUTPUT,
    UPDATE,
    DRAIN,
    DONE,
    REJECT
  } state_e;

  typedef enum logic [1:0] {
    A_COMPLEX = 2'd0,
    A_REAL_I  = 2'd1,
    A_REAL_Q  = 2'd2,
    A_COEF    = 2'd3
  } a_field_e;

  typedef enum logic [2:0] {
    B_COMPLEX = 3'd0,
    B_REAL_Q  = 3'd1,
    B_ONE     = 3'd2,
    B_LOADED  = 3'd3,
    B_MU      = 3'd4,
    B_UNIT15  = 3'd5
  } b_source_e;

  typedef enum logic [1:0] {
    WIDTH_MATRIX = 2'd0,
    WIDTH_VECTOR = 2'd1,
    WIDTH_COEF   = 2'd2
  } width_e;

  typedef enum logic [1:0] {
    DEST_RAM   = 2'd0,
    DEST_PIVOT = 2'd1,
    DEST_NORM  = 2'd2
  } dest_e;

  typedef enum logic [2:0] {
    TRACK_NONE     = 3'd0,
    TRACK_CROSS    = 3'd1,
    TRACK_ZETA     = 3'd2,
    TRACK_PSI      = 3'd3,
    TRACK_SOLUTION = 3'd4
  } track_e;

  // result handling, carried with every product and used at the last one of a group
  typedef struct packed {
    logic signed [SHIFT_WIDTH-1:0] shift;
    width_e width;
    logic floor;
    dest_e dest;
    logic [hmp_pkg::GRAM_ADDR_WIDTH-1:0] addr;
    track_e track;
  } post_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    hmp_pkg::mac_op_e op;
    a_field_e a_field;
    logic auto_window;
    logic [WINDOW_WIDTH-1:0] window;
    b_source_e b_source;
    logic negate;
    post_t post;
  } product_t;

  // what the array stages keep of a product
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    hmp_pkg::mac_op_e op;
    post_t post;
  } issue_t;

  typedef struct packed {
    logic  valid;
    logic  last;
    post_t post;
  } tag_t;

  // bits needed by a two's complement value
  function automatic logic [LENGTH_WIDTH-1:0] length_of(logic signed [FIELD_WIDTH-1:0] value);
    logic [LENGTH_WIDTH-1:0] length;
    length = 1;
    for (int bit_index = 0; bit_index < FIELD_WIDTH - 1; bit_index++) begin
      if (value[bit_index] != value[FIELD_WIDTH-1]) begin
        length = LENGTH_WIDTH'(bit_index + 2);
      end
    end
    return length;
  endfunction

  // right shift that brings a value of that length into an operand
  function automatic logic [WINDOW_WIDTH-1:0] window_of(logic [LENGTH_WIDTH-1:0] length);
    return (length > LENGTH_WIDTH'(MANT_WIDTH)) ? WINDOW_WIDTH'(length - LENGTH_WIDTH'(MANT_WIDTH)) : '0;
  endfunction

endpackage
