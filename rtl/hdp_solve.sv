// Microsequenced binary32 least-squares engine on one complex FMA pipeline.
module hdp_solve
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES = 32,
    parameter int unsigned CROSS_TERMS = 2
) (
    input logic clk,
    input logic rst_n,

    hdp_cfg_if.unit    cfg,
    hdp_job_if.engine  job,
    hdp_pass_if.master pass,
    hdp_tbl_wr_if.src  tbl_wr,
    hdp_bank_if.mon    bank,
    hdp_win_if.slave   win
);

  localparam int unsigned NUM_COEFS = POLY_ORDER * MEMORY_DEPTH;
  localparam int unsigned CROSS_COEFS = POLY_ORDER - 1;  // per enabled cross term
  localparam int unsigned SOLVE_MAX = NUM_COEFS + CROSS_COEFS * CROSS_TERMS;  // n with every term on
  localparam int unsigned MATRIX_ROWS = SOLVE_MAX > 8 ? SOLVE_MAX : 8;  // node values need 8 rows
  localparam int unsigned WS_ROWS = MATRIX_ROWS + VECTOR_ROWS;
  localparam int unsigned PHYS_COL_W = SOLVE_MAX + 4 > 32 ? 6 : 5;  // n and the scalar columns
  localparam int unsigned PHYS_COLS = 1 << PHYS_COL_W;
  localparam int unsigned WS_DEPTH = WS_ROWS << PHYS_COL_W;
  localparam int unsigned WS_PHYS_W = $clog2(WS_DEPTH);
  localparam int unsigned STORE_CH_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned ITER_W = 9;
  localparam logic [FP_W-1:0] FP_HALF = 32'h3F00_0000;
  localparam logic [FP_W-1:0] FP_NEG_ONE = 32'hBF80_0000;
  localparam logic [FP_W-1:0] FP_MIN_NORMAL = 32'h0080_0000;
  localparam logic [FP_W-1:0] FP_RANGE_LIMIT = 32'h4080_0000;

  typedef logic signed [BOUND_W-1:0] bound_t;

  // JOB REGISTERS
  solve_state_e state;
  /* verilator lint_off UNUSEDSIGNAL */  // control fields are read by the sequencer
  uinstr_t ui;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHANNEL_W-1:0] run_channel;
  logic [CAP_LEN_W-1:0] run_len;
  hdp_solve_mode_e run_mode;
  logic run_verify;
  logic [FP_W-1:0] run_ep_base;
  logic [FP_W-1:0] run_ep_prev;
  logic run_ep_prev_valid;
  logic [FP_W-1:0] lambda;
  logic [5:0] run_exponent;
  logic [7:0] run_sweeps;
  hdp_pairing_t run_pairing;  // the SOLVE's own copy, fixed for the whole job
  logic [COEF_INDEX_W-1:0] coefs_dec;  // n - 1, with the enabled cross terms packed after K M

  function automatic logic [COEF_INDEX_W-1:0] job_coefs_dec(input hdp_pairing_t pairing);
    job_coefs_dec = COEF_INDEX_W'(NUM_COEFS - 1);
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      if (term < int'(CROSS_TERMS) && pairing[term].enable) begin
        job_coefs_dec = job_coefs_dec + COEF_INDEX_W'(CROSS_COEFS);
      end
    end
  endfunction

  // LOOP NEST
  /* verilator lint_off UNUSEDSIGNAL */  // the working store takes the low bits
  bound_t loop_j;
  bound_t loop_i;
  /* verilator lint_on UNUSEDSIGNAL */
  bound_t loop_k;
  bound_t k_first;
  logic i_active;
  logic [5:0] node;  // i_hi, the slow companion of i
  logic [1:0] tap;  // i_lo, i modulo M

  // ADDRESS GENERATORS
  typedef logic [WS_ROW_W-1:0] index_t;

  function automatic index_t index_value(input index_sel_e sel, input index_t fixed,
                                         input index_t i, input index_t j, input index_t k);
    unique case (sel)
      SEL_I:   index_value = i;
      SEL_J:   index_value = j;
      SEL_K:   index_value = k;
      default: index_value = fixed;
    endcase
  endfunction

  // Node values of the conversion, node * 4 + tap, in even rows of 64 words, so that they fill the
  // first 256 words of the store whatever its row length.
  function automatic logic [WS_ADDR_W-1:0] node_tap_addr(input logic [5:0] node_index,
                                                         input logic [1:0] tap_index);
    node_tap_addr = {3'd0, node_index[5:4], 1'b0, node_index[3:0], tap_index};
  endfunction

  // CROSS COEFFICIENT COLUMNS
  // A fit packs the enabled terms after K M. The store and the active copy loaded from it keep
  // every term at K M + j (K - 1), with zeros for a disabled one. In a cross conversion, order
  // k + 1 of term j is read at cross_base[j] + k; a disabled term reads some other column, which
  // is harmless because its table is written as zero.
  hdp_pairing_t conv_pairing;  // pairing of the coefficients in ROW_P
  logic conv_unpacked;  // ROW_P holds the active copy as loaded
  logic [CROSS_TERMS_MAX-1:0][WS_COL_W-1:0] cross_base;  // column of order 1 of each term
  logic [CROSS_TERMS_MAX-1:0][WS_COL_W-1:0] packed_base;  // the same in the fit

  function automatic logic [CROSS_TERMS_MAX-1:0][WS_COL_W-1:0] term_bases(
      input hdp_pairing_t pairing, input logic every_term);
    logic [WS_COL_W-1:0] next;
    next = WS_COL_W'(NUM_COEFS);
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      term_bases[term] = next - 1'b1;
      if (every_term || (term < int'(CROSS_TERMS) && pairing[term].enable)) begin
        next = next + WS_COL_W'(CROSS_COEFS);
      end
    end
  endfunction

  assign cross_base = term_bases(conv_pairing, conv_unpacked);
  assign packed_base = term_bases(run_pairing, 1'b0);

  // Element e of LOAD and STORE: memory coefficient e below K M, cross coefficient e - K M above.
  typedef struct packed {
    logic [1:0] term;
    logic [2:0] order;  // k - 2
  } cross_index_t;

  function automatic cross_index_t split_cross(input logic [NODE_W-1:0] element);
    split_cross = '0;
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      for (int order = 0; order < POLY_ORDER - 1; order++) begin
        if (32'(element) == NUM_COEFS + term * CROSS_COEFS + order) begin
          split_cross = '{term: 2'(term), order: 3'(order)};
        end
      end
    end
  endfunction

  function automatic logic [NODE_W-1:0] store_entry(input logic [NODE_W-1:0] element);
    if (32'(element) < NUM_COEFS) return element;
    return NODE_W'(32) + element - NODE_W'(NUM_COEFS);
  endfunction

  cross_index_t store_src;
  /* verilator lint_off UNUSEDSIGNAL */  // the order does not decide the zero of a disabled term
  cross_index_t store_dst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WS_COL_W-1:0] store_col;


  function automatic logic [WS_ADDR_W-1:0] operand_addr(
      input operand_addr_t op, input index_t i, input index_t j, input index_t k,
      input logic [5:0] node_index, input logic [1:0] tap_index, input logic [NODE_W-1:0] lut_node,
      input logic xterm, input logic [CROSS_TERMS_MAX-1:0][WS_COL_W-1:0] base);
    logic [WS_COL_W-1:0] coef_col;
    if (!xterm) coef_col = WS_COL_W'(k[2:0] * 3'(MEMORY_DEPTH)) + WS_COL_W'(tap_index);
    else if (op.row == ROW_P) coef_col = base[tap_index] + WS_COL_W'(k[2:0]);
    else coef_col = WS_COL_W'(k[2:0] * 3'(CROSS_TERMS)) + WS_COL_W'(tap_index);
    unique case (op.mode)
      AM_NODE_TAP: operand_addr = node_tap_addr(node_index, tap_index);
      AM_KM: operand_addr = {op.row, coef_col};
      AM_NODE: operand_addr = {op.row, lut_node};
      default:
      operand_addr = {
        index_value(op.row_sel, op.row, i, j, k), index_value(op.col_sel, op.col, i, j, k)
      };
    endcase
  endfunction

  // CONSTANTS
  logic [FP_W-1:0] q_value;
  logic [FP_W-1:0] node_value;
  logic [6:0] rsqrt_index;
  logic [5:0] recip_index;
  logic [22:0] rsqrt_frac;
  logic [22:0] recip_frac;

  hdp_solve_rom u_rom (
      .rsqrt_index(rsqrt_index),
      .recip_index(recip_index),
      .q_order(loop_k[2:0]),
      .q_power(node[2:0]),
      .node(node),
      .rsqrt_frac(rsqrt_frac),
      .recip_frac(recip_frac),
      .q_value(q_value),
      .node_value(node_value)
  );

  function automatic logic [FP_W-1:0] const_value(
      input const_e sel, input logic [FP_W-1:0] lambda_value, input logic [FP_W-1:0] threshold,
      input logic [FP_W-1:0] ep_base, input logic [FP_W-1:0] margin, input logic [FP_W-1:0] ep_prev,
      input logic [FP_W-1:0] conv, input logic [FP_W-1:0] q_coef, input logic [FP_W-1:0] node_env,
      input logic [FP_W-1:0] floor);
    unique case (sel)
      CK_ONE: const_value = FLOAT_ONE;
      CK_HALF: const_value = FP_HALF;
      CK_NEG_ONE: const_value = FP_NEG_ONE;
      CK_LAMBDA: const_value = lambda_value;
      CK_SINGULAR: const_value = threshold;
      CK_MIN_NORM: const_value = FP_MIN_NORMAL;
      CK_EP_BASE: const_value = ep_base;
      CK_MARGIN: const_value = margin;
      CK_EP_PREV: const_value = ep_prev;
      CK_CONV: const_value = conv;
      CK_QCOEF: const_value = q_coef;
      CK_NODE: const_value = node_env;
      CK_FLOOR: const_value = floor;
      CK_RANGE: const_value = FP_RANGE_LIMIT;
      default: const_value = FLOAT_ZERO;
    endcase
  endfunction

  // ISSUE
  index_t index_i;
  index_t index_j;
  index_t index_k;
  logic [NODE_W-1:0] lut_node;
  logic issue;
  logic [WS_ADDR_W-1:0] addr_a;
  logic [WS_ADDR_W-1:0] addr_b;
  logic [WS_ADDR_W-1:0] addr_c;
  logic [WS_ADDR_W-1:0] addr_d;
  logic [FP_W-1:0] const_a;
  logic [FP_W-1:0] const_b;
  logic [FP_W-1:0] const_c;

  always_comb begin
    issue = (state == SS_ISSUE) && i_active;
    index_i = loop_i[WS_ROW_W-1:0];
    index_j = loop_j[WS_ROW_W-1:0];
    index_k = loop_k[WS_ROW_W-1:0];
    lut_node = loop_i[NODE_W-1:0];
    addr_a = operand_addr(ui.a.addr, index_i, index_j, index_k, node, tap, lut_node, ui.xterm,
                          cross_base);
    addr_b = operand_addr(ui.b.addr, index_i, index_j, index_k, node, tap, lut_node, ui.xterm,
                          cross_base);
    addr_c = operand_addr(ui.c.addr, index_i, index_j, index_k, node, tap, lut_node, ui.xterm,
                          cross_base);
    addr_d = operand_addr(ui.d.addr, index_i, index_j, index_k, node, tap, lut_node, ui.xterm,
                          cross_base);
    const_a = const_value(
      ui.a.konst,
      lambda,
      cfg.glob.singular_threshold,
      run_ep_base,
      cfg.glob.verify_margin,
      run_ep_prev,
      cfg.glob.conv_threshold,
      q_value,
      node_value,
      cfg.glob.verify_floor
    );
    const_b = const_value(
      ui.b.konst,
      lambda,
      cfg.glob.singular_threshold,
      run_ep_base,
      cfg.glob.verify_margin,
      run_ep_prev,
      cfg.glob.conv_threshold,
      q_value,
      node_value,
      cfg.glob.verify_floor
    );
    const_c = const_value(
      ui.c.konst,
      lambda,
      cfg.glob.singular_threshold,
      run_ep_base,
      cfg.glob.verify_margin,
      run_ep_prev,
      cfg.glob.conv_threshold,
      q_value,
      node_value,
      cfg.glob.verify_floor
    );
  end

  // WORKING STORE
  logic ws_read_a;
  logic [WS_ADDR_W-1:0] ws_addr_a;
  hdp_cfloat_t ws_data_a;
  hdp_cfloat_t ws_data_b;
  hdp_cfloat_t ws_data_c;
  logic ws_we;
  logic [WS_ADDR_W-1:0] ws_wr_addr;
  hdp_cfloat_t ws_wr_data;
  logic ws_write;
  logic [WS_PHYS_W-1:0] ws_write_addr;
  hdp_cfloat_t ws_write_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the upper bits count table nodes in the sequencer
  logic [ITER_W-1:0] move_index;  // LOAD, TABLE and STORE element counter
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] move_node;
  logic [1:0] move_tap;

  // The vector rows sit right after the matrix rows that the build needs, and their scalar columns
  // take the last four words of a row. A column past the row length of a matrix row runs on into
  // the next row, which the table nodes use.
  function automatic logic [WS_PHYS_W-1:0] ws_phys(input logic [WS_ADDR_W-1:0] addr);
    logic [WS_ROW_W-1:0] row;
    logic [WS_COL_W-1:0] col;
    row = addr[WS_ADDR_W-1-:WS_ROW_W];
    col = addr[WS_COL_W-1:0];
    if (row >= ROW_P) begin
      row = row - ROW_P + WS_ROW_W'(MATRIX_ROWS);
      if (col >= COL_SCALAR) col = col - COL_SCALAR + WS_COL_W'(PHYS_COLS - 4);
    end
    ws_phys = WS_PHYS_W'((WS_PHYS_W'(row) << PHYS_COL_W) + WS_PHYS_W'(col));
  endfunction

  // LMS UPDATE LOOP ISSUE
  logic lms_issue;
  logic [WS_ADDR_W-1:0] lms_addr_a;
  logic [WS_ADDR_W-1:0] lms_addr_b;
  logic [WS_ADDR_W-1:0] lms_addr_c;
  logic [WS_ADDR_W-1:0] lms_addr_d;
  logic lms_a_sample;
  logic lms_b_sample;
  logic lms_c_sample;
  hdp_cfloat_t lms_value_a;
  hdp_cfloat_t lms_value_b;
  hdp_cfloat_t lms_value_c;
  logic lms_a_conj;
  logic lms_b_neg;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic lms_table_read;
  logic lms_update;
  logic lms_pop;
  logic lms_fifo_empty;
  logic lms_fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NODE_W-1:0] move_lut_node;

  assign move_lut_node = move_index[NODE_W-1:0];

  always_comb begin
    ws_read_a = issue || lms_issue;
    ws_addr_a = addr_a;
    if (state == SS_TABLE) begin
      ws_read_a = 1'b1;
      ws_addr_a = ui.lut ? {ROW_LMS_F, move_lut_node} : node_tap_addr(move_node, move_tap);
    end else if (state == SS_STORE) begin
      ws_read_a = 1'b1;
      ws_addr_a = ui.lut ? {ROW_LMS_F, move_lut_node} : {ROW_P, store_col};
    end
  end

  // The loop addresses come from registers, so they join the microcode addresses after the mapping.
  logic [WS_PHYS_W-1:0] ws_phys_a;
  logic [WS_PHYS_W-1:0] ws_phys_b;
  logic [WS_PHYS_W-1:0] ws_phys_c;

  always_comb begin
    ws_phys_a = lms_issue ? ws_phys(lms_addr_a) : ws_phys(ws_addr_a);
    ws_phys_b = lms_issue ? ws_phys(lms_addr_b) : ws_phys(addr_b);
    ws_phys_c = lms_issue ? ws_phys(lms_addr_c) : ws_phys(addr_c);
  end

  hdp_ram_1r1w #(
      .WIDTH(2 * FP_W),
      .DEPTH(WS_DEPTH)
  ) u_ws_a (
      .clk(clk),
      .wr_en(ws_write),
      .wr_addr(ws_write_addr),
      .wr_data(ws_write_data),
      .rd_en(ws_read_a),
      .rd_addr(ws_phys_a),
      .rd_data(ws_data_a)
  );

  hdp_ram_1r1w #(
      .WIDTH(2 * FP_W),
      .DEPTH(WS_DEPTH)
  ) u_ws_b (
      .clk(clk),
      .wr_en(ws_write),
      .wr_addr(ws_write_addr),
      .wr_data(ws_write_data),
      .rd_en(issue || lms_issue),
      .rd_addr(ws_phys_b),
      .rd_data(ws_data_b)
  );

  hdp_ram_1r1w #(
      .WIDTH(2 * FP_W),
      .DEPTH(WS_DEPTH)
  ) u_ws_c (
      .clk(clk),
      .wr_en(ws_write),
      .wr_addr(ws_write_addr),
      .wr_data(ws_write_data),
      .rd_en(issue || lms_issue),
      .rd_addr(ws_phys_c),
      .rd_data(ws_data_c)
  );

  // OPERAND STAGE
  logic job_start;
  logic flag_singular;
  logic flag_den_ok;
  logic flag_rose;
  logic flag_close;
  logic fma_in_valid;
  logic fma_conj;
  hdp_cfloat_t fma_a;
  hdp_cfloat_t fma_b;
  hdp_cfloat_t fma_c;
  logic [WS_ADDR_W-1:0] fma_addr_d;
  logic fma_write;
  writeback_e fma_wb;

  hdp_solve_operand u_operand (
      .clk(clk),
      .rst_n(rst_n),
      .job_start(job_start),
      .issue(issue),
      .ui(ui),
      .c_zero(ui.c_first_zero && (loop_k == k_first)),
      .const_a(const_a),
      .const_b(const_b),
      .const_c(const_c),
      .addr_d(addr_d),
      .lms_issue(lms_issue),
      .lms_a_sample(lms_a_sample),
      .lms_b_sample(lms_b_sample),
      .lms_c_sample(lms_c_sample),
      .lms_value_a(lms_value_a),
      .lms_value_b(lms_value_b),
      .lms_value_c(lms_value_c),
      .lms_a_conj(lms_a_conj),
      .lms_b_neg(lms_b_neg),
      .lms_addr_d(lms_addr_d),
      .ws_data_a(ws_data_a),
      .ws_data_b(ws_data_b),
      .ws_data_c(ws_data_c),
      .flag_singular(flag_singular),
      .flag_den_ok(flag_den_ok),
      .flag_rose(flag_rose),
      .flag_close(flag_close),
      .fma_in_valid(fma_in_valid),
      .fma_conj(fma_conj),
      .fma_a(fma_a),
      .fma_b(fma_b),
      .fma_c(fma_c),
      .fma_addr_d(fma_addr_d),
      .fma_write(fma_write),
      .fma_wb(fma_wb)
  );

  // COMPLEX FMA
  logic fma_out_valid;
  hdp_cfloat_t fma_y;

  hdp_cfma u_cfma (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fma_in_valid),
      .conj_a(fma_conj),
      .a(fma_a),
      .b(fma_b),
      .c(fma_c),
      .out_valid(fma_out_valid),
      .y(fma_y)
  );

  // WRITE-BACK
  logic outstanding_zero;
  logic [FP_W-1:0] ep_value;
  logic store_rd_en;
  hdp_cfloat_t store_rd_data;
  logic store_rd_identity;
  logic load_pending;
  logic [NODE_W-1:0] load_index;
  logic pass_we;
  logic [WS_ADDR_W-1:0] pass_addr;
  hdp_cfloat_t pass_data;

  hdp_solve_writeback u_writeback (
      .clk(clk),
      .rst_n(rst_n),
      .fma_in_write(fma_write),
      .fma_in_addr_d(fma_addr_d),
      .fma_in_wb(fma_wb),
      .fma_out_valid(fma_out_valid),
      .fma_y(fma_y),
      .rsqrt_index(rsqrt_index),
      .recip_index(recip_index),
      .rsqrt_frac(rsqrt_frac),
      .recip_frac(recip_frac),
      .issue(issue || lms_issue),
      .outstanding_zero(outstanding_zero),
      .flag_den_ok(flag_den_ok),
      .ep_value(ep_value),
      .pass_we(pass_we),
      .pass_addr(pass_addr),
      .pass_data(pass_data),
      .load_pending(load_pending),
      .load_lut(ui.lut),
      .load_index(load_index),
      .store_rd_data(store_rd_data),
      .store_rd_identity(store_rd_identity),
      .ws_we(ws_we),
      .ws_wr_addr(ws_wr_addr),
      .ws_wr_data(ws_wr_data)
  );

  // COEFFICIENT STORE
  logic store_wr_en;
  logic [NODE_W-1:0] store_index;
  hdp_pairing_t active_pairing;

  always_comb begin
    store_src = split_cross(move_index[NODE_W-1:0]);
    store_dst = split_cross(store_index);
    if (32'(move_index) < NUM_COEFS) store_col = move_index[WS_COL_W-1:0];
    else store_col = packed_base[store_src.term] + 1'b1 + WS_COL_W'(store_src.order);
  end

  hdp_solve_store #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COEFS(NUM_COEFS),
      .CROSS_COEFS(CROSS_COEFS * CROSS_TERMS),
      .LUT_NODES(LUT_NODES)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .clear(bank.clear),
      .poly_active(bank.poly_active),
      .lut_active(bank.lut_active),
      .job_busy(job.busy),
      .rd_en(store_rd_en),
      .rd_lut(ui.lut),
      .rd_channel(run_channel[STORE_CH_W-1:0]),
      .rd_index(ui.lut ? move_index[NODE_W-1:0] : store_entry(move_index[NODE_W-1:0])),
      .rd_data(store_rd_data),
      .rd_identity(store_rd_identity),
      .wr_en(store_wr_en),
      .wr_lut(ui.lut),
      .wr_channel(run_channel[STORE_CH_W-1:0]),
      .wr_index(ui.lut ? store_index : store_entry(store_index)),
      .wr_data(ws_data_a),
      .wr_zero(!ui.lut && (32'(store_index) >= NUM_COEFS) && !run_pairing[store_dst.term].enable),
      .wr_pairing(run_pairing),
      .active_pairing(active_pairing),
      .win(win)
  );

  // PASSES
  logic pass_start;
  logic pass_finished;
  logic pass_pending;
  logic cancel;
  logic lms_start;
  logic lms_finished;
  logic lms_block_start;
  logic [CAP_LEN_W-1:0] lms_block_first;
  logic [CAP_LEN_W-1:0] lms_block_count;
  logic lms_block_busy;

  hdp_solve_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .start(pass_start),
      .cancel(cancel),
      .pending(pass_pending),
      .with_ep(ui.flag),
      .ep_only(ui.pad),
      .basis_on_x(ui.basis_on_x),
      .last(coefs_dec),
      .len(run_len),
      .finished(pass_finished),
      .lms_start(lms_block_start),
      .lms_first(lms_block_first),
      .lms_count(lms_block_count),
      .lms_busy(lms_block_busy),
      .pass(pass),
      .ws_we(pass_we),
      .ws_addr(pass_addr),
      .ws_data(pass_data)
  );

  // A LOAD brings the active copy with its own pairing, which the conversion that follows uses.
  // Every pass changes ROW_P, after which the job's own pairing applies.
  always_ff @(posedge clk) begin
    if (job_start || pass_start) begin
      conv_pairing <= job.job.pairing;
      conv_unpacked <= 1'b0;
      if (pass_start) conv_pairing <= run_pairing;
    end else if (state == SS_LOAD && !ui.lut) begin
      conv_pairing <= active_pairing;
      conv_unpacked <= 1'b1;
    end
  end

  // WORKING STORE WRITE PORT
  // The port is registered because it fans out to every register-file tile of the three copies.
  // A write in the cycle of an abort is dropped. FMA results still in flight are written before the
  // aborted job gives its done, so the store is idle once the job has ended.
  always_ff @(posedge clk) begin
    if (!rst_n) ws_write <= 1'b0;
    else ws_write <= ws_we && !cancel;
  end

  always_ff @(posedge clk) begin
    ws_write_addr <= ws_phys(ws_wr_addr);
    ws_write_data <= ws_wr_data;
  end

  // TABLE WRITES
  logic table_replica;
  logic table_lut;
  logic table_cross;
  logic table_last;
  logic [CROSS_TERMS_MAX-1:0] term_enabled;

  always_comb begin
    for (int term = 0; term < CROSS_TERMS_MAX; term++) term_enabled[term] = conv_pairing[term].enable;
  end

  // A cross conversion skips its polynomial steps when the pairing of the coefficients it converts
  // enables no term of the build: the active copy's in the replica load, the job's in the others.
  logic conv_no_terms;

  always_comb begin
    conv_no_terms = 1'b1;
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      if (term < int'(CROSS_TERMS) && term_enabled[term]) conv_no_terms = 1'b0;
    end
  end

  hdp_solve_table #(
      .CROSS_TERMS(CROSS_TERMS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .read(state == SS_TABLE),
      .cancel(cancel),
      .lut(ui.lut),
      .lut_node(move_lut_node),
      .node(move_node),
      .tap(move_tap),
      .value(ws_data_a),
      .replica(table_replica),
      .stage_lut(table_lut),
      .xterm(table_cross),
      .last(table_last),
      .term_enabled(term_enabled),
      .pairing(conv_pairing),
      .channel(run_channel),
      .tbl_wr(tbl_wr)
  );

  // SEQUENCER
  hdp_solve_seq #(
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .CROSS_TERMS(CROSS_TERMS),
      .ITER_W(ITER_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_req(job.req),
      .job_kind(job.job.kind),
      .job_abort(job.abort),
      .coefs_dec(coefs_dec),
      .job_start(job_start),
      .cancel(cancel),
      .done(job.done),
      .status(job.status),
      .state(state),
      .ui(ui),
      .outstanding_zero(outstanding_zero),
      .pass_finished(pass_finished),
      .pass_pending(pass_pending),
      .flag_singular(flag_singular),
      .flag_rose(flag_rose),
      .run_verify(run_verify),
      .run_mode(run_mode),
      .run_no_terms(conv_no_terms),
      .loop_i(loop_i),
      .loop_j(loop_j),
      .loop_k(loop_k),
      .k_first(k_first),
      .i_active(i_active),
      .node(node),
      .tap(tap),
      .move_index(move_index),
      .move_node(move_node),
      .move_tap(move_tap),
      .load_index(load_index),
      .store_index(store_index),
      .table_replica(table_replica),
      .table_lut(table_lut),
      .table_cross(table_cross),
      .table_last(table_last),
      .pass_start(pass_start),
      .load_pending(load_pending),
      .store_rd_en(store_rd_en),
      .store_wr_en(store_wr_en),
      .lms_start(lms_start),
      .lms_finished(lms_finished)
  );

  // LMS UPDATE LOOP
  hdp_solve_lms u_lms (
      .clk(clk),
      .rst_n(rst_n),
      .start(lms_start),
      .cancel(cancel),
      .len(run_len),
      .sweeps(run_sweeps),
      .mu_exp(run_exponent),
      .finished(lms_finished),
      .block_start(lms_block_start),
      .block_first(lms_block_first),
      .block_count(lms_block_count),
      .block_busy(lms_block_busy),
      .sample_valid(pass.sample_valid),
      .sample(pass.sample),
      .issue(lms_issue),
      .addr_a(lms_addr_a),
      .addr_b(lms_addr_b),
      .addr_c(lms_addr_c),
      .addr_d(lms_addr_d),
      .a_sample(lms_a_sample),
      .b_sample(lms_b_sample),
      .c_sample(lms_c_sample),
      .value_a(lms_value_a),
      .value_b(lms_value_b),
      .value_c(lms_value_c),
      .a_conj(lms_a_conj),
      .b_neg(lms_b_neg),
      .table_read(lms_table_read),
      .update(lms_update),
      .pop(lms_pop),
      .fifo_empty(lms_fifo_empty),
      .fifo_full(lms_fifo_full)
  );

  // JOB INTERFACE
  always_ff @(posedge clk) begin
    if (job_start) begin
      run_channel <= job.job.channel;
      run_len <= job.job.len;
      run_mode <= job.job.mode;
      run_verify <= job.verify;
      run_ep_base <= job.ep_base;
      run_ep_prev <= job.ep_prev;
      run_ep_prev_valid <= job.ep_prev_valid;
      run_exponent <= job.job.exponent;
      run_sweeps <= job.job.sweeps;
      run_pairing <= CROSS_TERMS > 0 ? job.job.pairing : PAIRING_NONE;
      coefs_dec <= job_coefs_dec(job.job.pairing);
      lambda <= {1'b0, 8'd127 - {2'b00, job.job.exponent}, 23'd0};
    end
  end

  assign pass.pairing = run_pairing;

  assign job.ready = state == SS_IDLE;
  assign job.busy = state != SS_IDLE;
  assign job.ep = ep_value;
  assign job.ep_rose = flag_rose;
  assign job.ep_close = flag_close && run_ep_prev_valid;

endmodule
