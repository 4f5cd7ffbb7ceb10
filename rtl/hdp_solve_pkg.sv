// Microcode format and working-store map of the least-squares engine.
package hdp_solve_pkg;

  // WORKING STORE
  // The microcode sees rows and columns of 64 words. The vector rows and their four scalar columns
  // are at the top, and the datapath maps them onto the rows and columns that the build holds.
  localparam int unsigned WS_ROW_W = 6;
  localparam int unsigned WS_COL_W = 6;
  localparam int unsigned WS_ADDR_W = WS_ROW_W + WS_COL_W;
  localparam logic [WS_ROW_W-1:0] ROW_P = 6'd60;  // first vector row, p, then y, z and the coefficients
  localparam logic [WS_COL_W-1:0] COL_SCALAR = 6'd60;  // first scalar column of the vector rows
  localparam int unsigned VECTOR_ROWS = 4;
  localparam logic [WS_ADDR_W-1:0] ADDR_EP = {ROW_P, 6'd63};
  localparam logic [WS_ADDR_W-1:0] ADDR_EP_NUM = {ROW_P, 6'd60};
  localparam logic [WS_ADDR_W-1:0] ADDR_EP_DEN = {ROW_P, 6'd61};

  // Table adaptation reuses the matrix rows: D in rows 0 and 1, F0 and then F in rows 2 and 3, and
  // the per-sample rings of the update loop in row 6.
  localparam logic [WS_ROW_W-1:0] ROW_LMS_D = 6'd0;
  localparam logic [WS_ROW_W-1:0] ROW_LMS_F = 6'd2;
  localparam logic [WS_ROW_W-1:0] ROW_LMS_RING = 6'd6;
  localparam int unsigned LMS_RING_W = 2;  // four entries per ring, indexed by sample

  // An operation issued in cycle t has its result in the working store from cycle t + WRITE_AFTER_ISSUE + 1
  localparam int unsigned WRITE_AFTER_ISSUE = hdp_pkg::LAT_CFMA + 3;

  // MICROCODE
  localparam int unsigned UPC_W = 8;
  localparam int unsigned BOUND_W = 10;  // signed loop bounds

  typedef enum logic [3:0] {
    UK_VEC    = 4'd0,  // loop nest of complex FMAs
    UK_JSET   = 4'd1,
    UK_JNEXT  = 4'd2,
    UK_BRANCH = 4'd3,
    UK_PASS   = 4'd4,  // correlation passes into the working store
    UK_LOAD   = 4'd5,  // active coefficients into ROW_P
    UK_TABLE  = 4'd6,  // node values to table writes
    UK_STORE  = 4'd7,  // ROW_P into the shadow copy
    UK_DONE_OK = 4'd8,
    UK_DONE_SINGULAR = 4'd9,
    UK_DONE_ROLLED_BACK = 4'd10,
    UK_LMS    = 4'd11  // LMS update loop, frame schedule of hdp_solve_lms
  } ukind_e;

  typedef enum logic [1:0] {
    SEL_FIX = 2'd0,
    SEL_I   = 2'd1,
    SEL_J   = 2'd2,
    SEL_K   = 2'd3
  } index_sel_e;

  typedef enum logic [1:0] {
    AM_RC       = 2'd0,  // row and column selected separately
    AM_NODE_TAP = 2'd1,  // node * 4 + tap
    AM_KM       = 2'd2,  // fixed row, column k * M + tap
    AM_NODE     = 2'd3   // table node i in the row pair starting at an even row
  } addr_mode_e;

  typedef enum logic [3:0] {
    CK_ZERO     = 4'd0,
    CK_ONE      = 4'd1,
    CK_HALF     = 4'd2,
    CK_NEG_ONE  = 4'd3,
    CK_LAMBDA   = 4'd4,
    CK_SINGULAR = 4'd5,
    CK_MIN_NORM = 4'd6,
    CK_EP_BASE  = 4'd7,
    CK_MARGIN   = 4'd8,
    CK_EP_PREV  = 4'd9,
    CK_CONV     = 4'd10,
    CK_QCOEF    = 4'd11,  // q coefficient of order k + 1, power i_hi
    CK_NODE     = 4'd12,  // node i_hi / 63
    CK_FLOOR    = 4'd13,  // VERIFY_FLOOR
    CK_RANGE    = 4'd14   // 4.0, the first magnitude outside the 18-bit table range
  } const_e;

  typedef enum logic [3:0] {
    BD_ZERO    = 4'd0,
    BD_J       = 4'd1,
    BD_J_INC   = 4'd2,
    BD_J_DEC   = 4'd3,
    BD_K_INC   = 4'd4,
    BD_N_DEC   = 4'd5,  // n - 1 of the job
    BD_KO_DEC  = 4'd6,  // K - 1
    BD_KO_SUB2 = 4'd7,  // K - 2
    BD_NODES   = 4'd8,  // 64 M - 1; 64 C - 1 in a cross conversion
    BD_LUT_DEC = 4'd9,  // LUT_NODES - 1
    BD_KM_DEC  = 4'd10,  // K M - 1, the memory coefficients; K C - 1 in a cross conversion
    BD_ONE     = 4'd11
  } bound_e;

  typedef enum logic [1:0] {
    WB_NONE  = 2'd0,
    WB_RSQRT = 2'd1,  // reciprocal square root seed of the real part
    WB_RECIP = 2'd2   // reciprocal seed of the real part
  } writeback_e;

  typedef enum logic [2:0] {
    CMP_NONE    = 3'd0,
    CMP_SING_GE = 3'd1,  // singular unless a >= b
    CMP_DEN     = 3'd2,  // EP denominator usable when a > b
    CMP_ROSE    = 3'd3,  // a > b
    CMP_CLOSE   = 3'd4,  // |a| < b
    CMP_RANGE   = 3'd5   // singular unless |a.re| < b and |a.im| < b
  } compare_e;

  typedef enum logic [2:0] {
    BR_ALWAYS     = 3'd0,
    BR_SINGULAR   = 3'd1,
    BR_ROSE       = 3'd2,
    BR_NOT_VERIFY = 3'd3,
    BR_ILA        = 3'd4,
    BR_NO_TERMS   = 3'd5  // the converted coefficients enable no cross term
  } branch_e;


  typedef struct packed {
    addr_mode_e mode;
    index_sel_e row_sel;
    logic [WS_ROW_W-1:0] row;
    index_sel_e col_sel;
    logic [WS_COL_W-1:0] col;
  } operand_addr_t;

  typedef struct packed {
    logic from_const;
    const_e konst;
    operand_addr_t addr;
  } operand_t;

  typedef struct packed {
    ukind_e kind;
    operand_t a;
    logic a_conj;
    logic a_real;  // imaginary part forced to zero
    operand_t b;
    logic b_neg;
    logic b_real;
    operand_t c;
    logic c_first_zero;  // zero addend on the first k pass
    operand_t d;
    logic write;
    writeback_e wb;
    compare_e cmp;
    bound_e k_lo;
    bound_e k_hi;
    logic k_down;
    bound_e i_lo;
    bound_e i_hi;
    logic pad;  // every k pass lasts at least PAD_CYCLES; PASS: EP lane only
    branch_e branch;
    logic [UPC_W-1:0] target;  // branch and loop target
    logic flag;  // JSET and JNEXT: count down; PASS: EP lane; TABLE: replica
    logic basis_on_x;
    logic lut;  // LOAD, TABLE and STORE: gain-table copy and stage
    logic xterm;  // VEC and TABLE: the taps are the cross terms
  } uinstr_t;

  typedef enum logic [3:0] {
    SS_IDLE,
    SS_DECODE,
    SS_LOOP_START,
    SS_ISSUE,
    SS_DRAIN,
    SS_PASS,
    SS_LOAD,
    SS_TABLE,
    SS_STORE,
    SS_FINISH,
    SS_ABORT,
    SS_LMS
  } solve_state_e;

endpackage
