// Shared widths, formats, encodings and register map of the block.
package hdp_pkg;

  // BUILD LIMITS
  localparam int unsigned CHANNELS_MAX = 8;
  localparam int unsigned CHANNEL_W = 3;
  localparam int unsigned POLY_ORDER_MAX = 7;
  localparam int unsigned MEMORY_DEPTH_MAX = 4;
  localparam int unsigned LUT_NODES_MAX = 64;
  localparam int unsigned POLY_NODES = 64;
  localparam int unsigned NODE_W = 6;
  localparam int unsigned CROSS_TERMS_MAX = 4;
  localparam int unsigned MEMORY_COEFS_MAX = POLY_ORDER_MAX * MEMORY_DEPTH_MAX;  // 28
  localparam int unsigned CROSS_COEFS_MAX = (POLY_ORDER_MAX - 1) * CROSS_TERMS_MAX;  // 24
  localparam int unsigned COEFS_MAX = MEMORY_COEFS_MAX + CROSS_COEFS_MAX;  // 52
  localparam int unsigned COEF_INDEX_W = 6;

  // SAMPLE FORMATS
  localparam int unsigned SAMPLE_W = 16;  // signed, full scale 1.0 = 2^15
  localparam int unsigned SAMPLE_FRAC = 15;
  localparam int unsigned OBS_W = 14;  // observation ADC, signed, full scale 2^13
  localparam int unsigned FRAC_W = 12;  // envelope fraction, one = 2^12
  localparam int unsigned COEF_W = 18;  // table gain, signed, one = 2^15
  localparam int unsigned COEF_FRAC = 15;
  localparam int unsigned FP_W = 32;  // IEEE-754 binary32
  localparam int unsigned ACC_W = 48;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } hdp_iq_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] q;
    logic signed [COEF_W-1:0] i;
  } hdp_coef_t;

  typedef struct packed {
    logic [FP_W-1:0] im;
    logic [FP_W-1:0] re;
  } hdp_cfloat_t;

  // Sideband that travels with every sample of the sample path
  typedef struct packed {
    logic valid;  // upstream sample, not a gap
    logic tdd;  // tdd_tx_on sampled with the input
    logic swap_lut;  // commit tag for the gain table
    logic swap_poly;  // commit tag for the polynomial stage
  } hdp_side_t;

  localparam hdp_coef_t COEF_ONE = '{q: '0, i: COEF_W'(1 << COEF_FRAC)};

  // PIPELINE LATENCY
  localparam int unsigned LAT_INGRESS = 1;
  localparam int unsigned LAT_CFR_STAGE = 44;
  localparam int unsigned LAT_CFR = 2 * LAT_CFR_STAGE;
  localparam int unsigned LAT_MAG = 9;  // envelope, inside LAT_LUT and LAT_MPOLY
  localparam int unsigned LAT_LUT = 15;
  localparam int unsigned LAT_MPOLY_BASE = 17;  // without cross terms
  localparam int unsigned LAT_PROT = 4;
  localparam int unsigned LAT_EGRESS = 1;
  localparam int unsigned LAT_TOTAL_MAX = 128;

  // A build with cross terms reads |v(n+1)| for the leading term, one cycle more
  function automatic int unsigned lat_mpoly(input int unsigned cross_terms);
    return LAT_MPOLY_BASE + ((cross_terms > 0) ? 1 : 0);
  endfunction

  function automatic int unsigned lat_total(input int unsigned cross_terms);
    return LAT_INGRESS + LAT_CFR + LAT_LUT + lat_mpoly(cross_terms) + LAT_PROT + LAT_EGRESS;
  endfunction

  // WIDE MODE
  // Channels 2k and 2k+1 carry the even and odd samples of one transmitter. A peak window closes
  // after half as many beats, so each CFR stage is 15 cycles shorter.
  localparam int unsigned LANES = 2;
  localparam int unsigned PAIRS_MAX = CHANNELS_MAX / LANES;
  localparam int unsigned LAT_CFR_STAGE_WIDE = 29;
  localparam int unsigned LAT_CFR_WIDE = 2 * LAT_CFR_STAGE_WIDE;

  function automatic int unsigned lat_total_wide(input int unsigned cross_terms);
    return LAT_INGRESS + LAT_CFR_WIDE + LAT_LUT + lat_mpoly(cross_terms) + LAT_PROT + LAT_EGRESS;
  endfunction

  // Wide mode exists only where a channel has a partner
  function automatic int unsigned wide_built(input int unsigned wide_mode,
                                             input int unsigned num_channels);
    return (num_channels > 1 && wide_mode != 0) ? 1 : 0;
  endfunction

  // CROSS TERMS
  // Term j scales v(n-d) by the table G_j(|v(n-d-l)|), with d in 0 .. M-1 and l in -1, +1, +2, +3.
  localparam int unsigned XTERM_LEAD = 1;  // largest lead, l = -1
  localparam int unsigned XTERM_LAG_MAX = 3;  // largest lag, l = +3
  localparam int unsigned XTERM_DELAY_W = 3;
  localparam int unsigned XTERM_OFFSET_W = 3;
  localparam int unsigned XTERM_FIELD_W = 8;  // one byte of the PAIRING register per term

  typedef struct packed {
    logic signed [XTERM_OFFSET_W-1:0] offset;  // l, legal -1, 1, 2, 3
    logic [XTERM_DELAY_W-1:0] delay;  // d, legal 0 .. MEMORY_DEPTH-1
    logic enable;
  } hdp_xterm_t;

  typedef hdp_xterm_t [CROSS_TERMS_MAX-1:0] hdp_pairing_t;

  localparam hdp_pairing_t PAIRING_NONE = '0;

  // Register image of a pairing: term j in bits [8j+6:8j], bit 8j+7 reads zero
  function automatic logic [31:0] pairing_to_word(input hdp_pairing_t pairing);
    logic [31:0] word;
    word = '0;
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      word[XTERM_FIELD_W*term+:XTERM_FIELD_W-1] = pairing[term];
    end
    return word;
  endfunction

  function automatic hdp_pairing_t word_to_pairing(input logic [31:0] word);
    hdp_pairing_t pairing;
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      pairing[term] = word[XTERM_FIELD_W*term+:XTERM_FIELD_W-1];
    end
    return pairing;
  endfunction

  // CFR
  localparam int unsigned CFR_STAGES = 2;
  localparam int unsigned CFR_TAPS = 63;
  localparam int unsigned CFR_TAP_W = 6;
  localparam int unsigned CFR_GENERATORS = 4;
  localparam int unsigned CFR_WIN_MAX = 8;
  localparam int unsigned CFR_WIN_W = 4;

  // OBSERVATION CAPTURE
  localparam int unsigned CAP_DEPTH = 4096;
  localparam int unsigned CAP_ADDR_W = 12;
  localparam int unsigned CAP_WORD_W = 32;
  localparam int unsigned ALIGN_WIN_MAX = 64;
  localparam int unsigned ALIGN_LAGS = ALIGN_WIN_MAX + 1;  // searched each side
  localparam int unsigned FARROW_TAPS = 4;
  localparam int unsigned CAP_MARGIN_BASE = 2 * ALIGN_LAGS + (FARROW_TAPS - 1) + (MEMORY_DEPTH_MAX - 1);
  localparam int unsigned CAP_LEN_MIN = 64;

  // 136 words without cross terms (longest len 3960), 140 with them (3956)
  function automatic int unsigned cap_margin(input int unsigned cross_terms);
    return CAP_MARGIN_BASE + ((cross_terms > 0) ? XTERM_LEAD + XTERM_LAG_MAX : 0);
  endfunction

  function automatic int unsigned cap_len_max(input int unsigned cross_terms);
    return CAP_DEPTH - cap_margin(cross_terms);
  endfunction
  localparam int unsigned CAP_LEN_W = 13;
  localparam int unsigned ALIGN_LAGS_PER_PASS = 8;
  localparam int unsigned CORR_LANES = 4;

  // TABLE ADAPTATION
  localparam int unsigned LMS_VALUE_W = 18;  // aligned stream values, Q15
  localparam int unsigned LMS_ERROR_W = LMS_VALUE_W + 1;
  localparam int unsigned LMS_MU_EXP_MIN = 4;  // largest step that stays stable with the update delay
  localparam int unsigned LMS_MU_EXP_MAX = 31;
  localparam int unsigned LMS_BLOCK = 16;  // samples per LMS pass
  localparam int unsigned LMS_FRAME = 19;  // cycles per sample in the update loop
  localparam int unsigned LMS_UPDATE_DELAY = 6;  // samples before an update is seen by a read

  // One sample of an LMS pass: x_al, e = x_al - y~, and the envelope of x_al on the gain table
  typedef struct packed {
    logic signed [LMS_VALUE_W-1:0] x_q;
    logic signed [LMS_VALUE_W-1:0] x_i;
    logic signed [LMS_ERROR_W-1:0] e_q;
    logic signed [LMS_ERROR_W-1:0] e_i;
    logic [NODE_W-1:0] node;  // left node, 0 .. LUT_NODES-2
    logic [FRAC_W:0] frac;  // 0 .. 4096
  } hdp_lms_sample_t;

  // COMMAND QUEUE AND COMPLETIONS
  localparam int unsigned CMD_QUEUE_DEPTH = 16;
  localparam int unsigned COMPL_FIFO_DEPTH = 16;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SAMPLE_INDEX_W = 32;
  localparam int unsigned COMMIT_AHEAD_MAX = 1 << 24;

  typedef enum logic [3:0] {
    OP_NOP     = 4'd0,
    OP_CAPTURE = 4'd1,
    OP_ALIGN   = 4'd2,
    OP_SOLVE   = 4'd3,
    OP_LMS     = 4'd4,
    OP_COMMIT  = 4'd5,
    OP_VERIFY  = 4'd6,
    OP_STATUS  = 4'd7,
    OP_CLEAR   = 4'd8
  } hdp_opcode_e;

  typedef enum logic [3:0] {
    ST_OK            = 4'd0,
    ST_ROLLED_BACK   = 4'd1,
    ST_BAD_COMMAND   = 4'd2,
    ST_BAD_CHANNEL   = 4'd3,
    ST_STATE         = 4'd4,
    ST_NOT_CONVERGED = 4'd5,
    ST_NO_CAPTURE    = 4'd6,
    ST_STALE_CAPTURE = 4'd7,
    ST_NOT_ALIGNED   = 4'd8,
    ST_ALIGN_RANGE   = 4'd9,
    ST_CAPTURE_ABORT = 4'd10,
    ST_SINGULAR      = 4'd11,
    ST_NOTHING_STAGED = 4'd12,
    ST_LATE          = 4'd13,
    ST_TIMEOUT       = 4'd14,
    ST_FAULT         = 4'd15
  } hdp_status_e;

  typedef enum logic [2:0] {
    CH_IDLE     = 3'd0,
    CH_POLY     = 3'd1,
    CH_TABLE    = 3'd2,
    CH_TRACKING = 3'd3,
    CH_FAULT    = 3'd4
  } hdp_chan_state_e;

  typedef enum logic [1:0] {
    AT_NOW      = 2'd0,
    AT_SAMPLE   = 2'd1,
    AT_NEXT_TDD = 2'd2
  } hdp_commit_at_e;

  typedef enum logic {
    TRIG_NOW    = 1'b0,
    TRIG_TDD_ON = 1'b1
  } hdp_trig_e;

  typedef enum logic {
    MODE_ILA      = 1'b0,
    MODE_TWO_PASS = 1'b1
  } hdp_solve_mode_e;

  typedef enum logic [1:0] {
    STAGE_POLY = 2'd0,
    STAGE_LUT  = 2'd1
  } hdp_stage_e;

  // Command word 0 fields
  localparam int unsigned CMD_OPCODE_LSB = 0;
  localparam int unsigned CMD_CHANNEL_LSB = 4;
  localparam int unsigned CMD_CHANNEL_W = 4;
  localparam int unsigned CMD_TAG_LSB = 8;
  localparam int unsigned CMD_ARG_LSB = 16;
  localparam int unsigned CMD_ARG_W = 16;

  // Decoded command as held in the queue
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    hdp_opcode_e opcode;
    logic [CMD_CHANNEL_W-1:0] channel;
    logic [CMD_ARG_W-1:0] arg;
    logic [31:0] param;
  } hdp_cmd_t;

  // Completion record, also the layout of the COMPLETION pop register
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CHANNEL_W-1:0] channel;
    hdp_opcode_e opcode;
    hdp_status_e status;
  } hdp_compl_t;

  // JOBS BETWEEN hdp_seq AND THE ENGINES
  typedef enum logic [2:0] {
    JOB_CAPTURE   = 3'd0,
    JOB_ALIGN     = 3'd1,
    JOB_SOLVE     = 3'd2,
    JOB_LMS       = 3'd3,
    JOB_EP        = 3'd4,
    JOB_STATUS_EP = 3'd5
  } hdp_job_e;

  typedef struct packed {
    hdp_job_e kind;
    logic [CHANNEL_W-1:0] channel;
    logic [CAP_LEN_W-1:0] len;
    hdp_trig_e trig;
    logic [6:0] win;
    hdp_solve_mode_e mode;
    logic [5:0] exponent;  // lambda or mu as 2^-exponent
    logic [7:0] sweeps;
    hdp_pairing_t pairing;  // SOLVE: copy of the channel's PAIRING taken at dispatch
  } hdp_job_t;

  // Version numbers kept per stage for each committed bank
  localparam int unsigned VERSION_W = 8;

  typedef struct packed {
    logic [VERSION_W-1:0] poly;
    logic [VERSION_W-1:0] lut;
  } hdp_versions_t;

  // CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    logic [FP_W-1:0] conv_threshold;
    logic [FP_W-1:0] singular_threshold;
    logic [FP_W-1:0] verify_margin;
    logic [FP_W-1:0] verify_floor;
    logic [SAMPLE_W-1:0] ep_peak;  // amplitude, 2^15 = full scale
    logic [FP_W-1:0] align_min_peak;
    logic [31:0] wait_timeout;
    logic [31:0] lease_timeout;
    logic [CAP_ADDR_W:0] align_corr_len;
  } hdp_glob_cfg_t;

  typedef struct packed {
    logic [15:0] loop_delay;  // cycles from reference tap to observation input
    logic [15:0] settle;  // cycles after an observation switch
    logic [CFR_STAGES-1:0][15:0] cfr_threshold;  // amplitude, 2^15 = full scale disables
    logic [CFR_STAGES-1:0][CFR_WIN_W-1:0] cfr_window;  // peak window half-width
    logic [31:0] plim_threshold;  // block power sum limit
    logic [3:0] plim_block_log2;  // 2^b samples per block
    logic [3:0] meter_log2;  // meters integrate 2^(p+8) samples
    logic plim_enable;
    hdp_pairing_t pairing;  // cross-term pairing for the next SOLVE
  } hdp_chan_cfg_t;

  // Per-channel live status towards the registers
  typedef struct packed {
    hdp_chan_state_e state;
    logic [7:0] round;
    logic converged;
    logic [FP_W-1:0] ep;
    logic fault;
  } hdp_chan_status_t;

  // REGISTER MAP (byte addresses)
  localparam int unsigned PADDR_W = 17;
  localparam logic [31:0] HDP_ID_VALUE = 32'h4844_5031;
  localparam logic [31:0] HDP_VERSION_VALUE = 32'h0001_0001;  // release 1.1

  localparam logic [PADDR_W-1:0] REG_ID = 'h0000;
  localparam logic [PADDR_W-1:0] REG_BUILD = 'h0004;
  localparam logic [PADDR_W-1:0] REG_VERSION = 'h0008;
  localparam logic [PADDR_W-1:0] REG_CMD_WORD0 = 'h0010;
  localparam logic [PADDR_W-1:0] REG_CMD_WORD1 = 'h0014;
  localparam logic [PADDR_W-1:0] REG_QUEUE_STATUS = 'h0018;
  localparam logic [PADDR_W-1:0] REG_COMPLETION = 'h001C;
  localparam logic [PADDR_W-1:0] REG_IRQ_STATUS = 'h0020;
  localparam logic [PADDR_W-1:0] REG_IRQ_ENABLE = 'h0024;
  localparam logic [PADDR_W-1:0] REG_CONV_THRESHOLD = 'h0030;
  localparam logic [PADDR_W-1:0] REG_SINGULAR_THRESHOLD = 'h0034;
  localparam logic [PADDR_W-1:0] REG_VERIFY_MARGIN = 'h0038;
  localparam logic [PADDR_W-1:0] REG_WAIT_TIMEOUT = 'h003C;
  localparam logic [PADDR_W-1:0] REG_LEASE_TIMEOUT = 'h0040;
  localparam logic [PADDR_W-1:0] REG_ALIGN_CORR_LEN = 'h0044;
  localparam logic [PADDR_W-1:0] REG_ALIGN_MIN_PEAK = 'h0048;
  localparam logic [PADDR_W-1:0] REG_VERIFY_FLOOR = 'h004C;
  localparam logic [PADDR_W-1:0] REG_EP_PEAK = 'h0050;
  localparam logic [PADDR_W-1:0] REG_WIDE_MODE = 'h0054;  // bit k joins channels 2k and 2k+1
  localparam logic [PADDR_W-1:0] REG_PAIRING_BASE = 'h0080;  // channel c at 0x080 + 4c

  localparam logic [PADDR_W-1:0] REG_CHAN_BASE = 'h0100;
  localparam int unsigned REG_CHAN_STRIDE = 'h40;
  localparam logic [5:0] CH_STATUS = 6'h00;
  localparam logic [5:0] CH_EP = 6'h04;
  localparam logic [5:0] CH_SNAP_STATUS = 6'h08;
  localparam logic [5:0] CH_SNAP_EP = 6'h0C;
  localparam logic [5:0] CH_LOOP_DELAY = 6'h10;
  localparam logic [5:0] CH_SETTLE = 6'h14;
  localparam logic [5:0] CH_CFR_THRESHOLD = 6'h18;
  localparam logic [5:0] CH_CFR_WINDOW = 6'h1C;
  localparam logic [5:0] CH_PULSE_ADDR = 6'h20;
  localparam logic [5:0] CH_PULSE_DATA = 6'h24;
  localparam logic [5:0] CH_PLIM_THRESHOLD = 6'h28;
  localparam logic [5:0] CH_PLIM_CONFIG = 6'h2C;
  localparam logic [5:0] CH_METER_IN = 6'h30;
  localparam logic [5:0] CH_METER_OUT = 6'h34;
  localparam logic [5:0] CH_SAT_COUNT = 6'h38;
  localparam logic [5:0] CH_CFR_SKIPPED = 6'h3C;

  localparam logic [PADDR_W-1:0] WIN_REF_BASE = 'h1_0000;
  localparam logic [PADDR_W-1:0] WIN_OBS_BASE = 'h1_4000;
  localparam logic [PADDR_W-1:0] WIN_COEF_BASE = 'h1_8000;
  localparam int unsigned WIN_COEF_STRIDE = 'h1000;
  localparam logic [11:0] COEF_POLY_ACTIVE = 12'h000;
  localparam logic [11:0] COEF_POLY_SHADOW = 12'h100;
  localparam logic [11:0] COEF_LUT_ACTIVE = 12'h200;
  localparam logic [11:0] COEF_LUT_SHADOW = 12'h400;
  localparam logic [11:0] COEF_CROSS_ACTIVE = 12'h600;  // 8i, i = j*(K-1) + k-2
  localparam logic [11:0] COEF_CROSS_SHADOW = 12'h700;
  localparam logic [11:0] COEF_PAIRING_ACTIVE = 12'h800;
  localparam logic [11:0] COEF_PAIRING_SHADOW = 12'h804;

  localparam int unsigned BUILD_WIDE_BIT = 24;

  // Interrupt status bits
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_OVERFLOW = 1;
  localparam int unsigned IRQ_FAULT = 2;
  localparam int unsigned IRQ_COMPL_FULL = 3;
  localparam int unsigned IRQ_W = 4;

  // FLOAT CONSTANTS
  localparam logic [FP_W-1:0] FLOAT_ZERO = 32'h0000_0000;
  localparam logic [FP_W-1:0] FLOAT_ONE = 32'h3F80_0000;

  // SOLVER PIPELINE
  localparam int unsigned LAT_FMA = 7;  // binary32 fused multiply-add
  localparam int unsigned LAT_CFMA = 2 * LAT_FMA;  // complex, two cascaded pairs

endpackage
