// Microsequenced binary32 least-squares engine on one complex FMA pipeline.
module hdp_solve
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES = 32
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
  localparam int unsigned MATRIX_ROWS = NUM_COEFS > 8 ? NUM_COEFS : 8;  // node values need 8 rows
  localparam int unsigned WS_ROWS = MATRIX_ROWS + VECTOR_ROWS;
  localparam int unsigned WS_DEPTH = WS_ROWS << WS_COL_W;
  localparam int unsigned WS_PHYS_W = $clog2(WS_DEPTH);
  localparam int unsigned STORE_CH_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned ITER_W = 9;
  localparam int unsigned OUTSTANDING_W = 5;
  localparam logic [FP_W-1:0] FP_HALF = 32'h3F00_0000;
  localparam logic [FP_W-1:0] FP_NEG_ONE = 32'hBF80_0000;
  localparam logic [FP_W-1:0] FP_MIN_NORMAL = 32'h0080_0000;
  localparam logic [FP_W-1:0] SIGN_BIT = 32'h8000_0000;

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

  function automatic logic [WS_ADDR_W-1:0] operand_addr(
      input operand_addr_t op, input index_t i, input index_t j, input index_t k,
      input logic [5:0] node_index, input logic [1:0] tap_index, input logic [NODE_W-1:0] lut_node);
    logic [WS_COL_W-1:0] coef_col;
    coef_col = WS_COL_W'(k[2:0] * 3'(MEMORY_DEPTH)) + WS_COL_W'(tap_index);
    unique case (op.mode)
      AM_NODE_TAP: operand_addr = WS_ADDR_W'({node_index, tap_index});
      AM_KM: operand_addr = {op.row, coef_col};
      AM_NODE: operand_addr = {op.row[WS_ROW_W-1:1], lut_node};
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
    addr_a = operand_addr(ui.a.addr, index_i, index_j, index_k, node, tap, lut_node);
    addr_b = operand_addr(ui.b.addr, index_i, index_j, index_k, node, tap, lut_node);
    addr_c = operand_addr(ui.c.addr, index_i, index_j, index_k, node, tap, lut_node);
    addr_d = operand_addr(ui.d.addr, index_i, index_j, index_k, node, tap, lut_node);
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

  // The vector rows 28 to 31 sit right after the matrix rows that the build needs.
  function automatic logic [WS_PHYS_W-1:0] ws_phys(input logic [WS_ADDR_W-1:0] addr);
    logic [WS_ROW_W-1:0] row;
    row = addr[WS_ADDR_W-1-:WS_ROW_W];
    if (row >= ROW_P) row = row - ROW_P + WS_ROW_W'(MATRIX_ROWS);
    ws_phys = WS_PHYS_W'({row, addr[WS_COL_W-1:0]});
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
      ws_addr_a = ui.lut ? {ROW_LMS_F[WS_ROW_W-1:1], move_lut_node} :
          WS_ADDR_W'({move_node, move_tap});
    end else if (state == SS_STORE) begin
      ws_read_a = 1'b1;
      ws_addr_a = ui.lut ? {ROW_LMS_F[WS_ROW_W-1:1], move_lut_node} :
          {ROW_P, move_index[WS_COL_W-1:0]};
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
  logic op_valid;
  logic op_a_const;
  logic op_a_real;
  logic op_a_conj;
  logic op_b_const;
  logic op_b_real;
  logic op_b_neg;
  logic op_c_const;
  logic op_c_zero;
  logic op_write;
  writeback_e op_wb;
  compare_e op_cmp;
  hdp_cfloat_t op_const_a;
  hdp_cfloat_t op_const_b;
  hdp_cfloat_t op_const_c;
  logic [WS_ADDR_W-1:0] op_addr_d;

  always_ff @(posedge clk) begin
    if (!rst_n) op_valid <= 1'b0;
    else op_valid <= issue || lms_issue;
  end

  // Loop operands from the sample pipeline take the place of the constants.
  always_ff @(posedge clk) begin
    if (lms_issue) begin
      op_a_const <= lms_a_sample;
      op_a_real <= 1'b0;
      op_a_conj <= lms_a_conj;
      op_b_const <= lms_b_sample;
      op_b_real <= 1'b0;
      op_b_neg <= lms_b_neg;
      op_c_const <= lms_c_sample;
      op_write <= 1'b1;
      op_wb <= WB_NONE;
      op_cmp <= CMP_NONE;
      op_c_zero <= 1'b0;
      op_const_a <= lms_value_a;
      op_const_b <= lms_value_b;
      op_const_c <= lms_value_c;
      op_addr_d <= lms_addr_d;
    end else begin
      op_a_const <= ui.a.from_const;
      op_a_real <= ui.a_real;
      op_a_conj <= ui.a_conj;
      op_b_const <= ui.b.from_const;
      op_b_real <= ui.b_real;
      op_b_neg <= ui.b_neg;
      op_c_const <= ui.c.from_const;
      op_write <= ui.write;
      op_wb <= ui.wb;
      op_cmp <= ui.cmp;
      op_c_zero <= ui.c_first_zero && (loop_k == k_first);
      op_const_a <= '{im: FLOAT_ZERO, re: const_a};
      op_const_b <= '{im: FLOAT_ZERO, re: const_b};
      op_const_c <= '{im: FLOAT_ZERO, re: const_c};
      op_addr_d <= addr_d;
    end
  end

  hdp_cfloat_t operand_a;
  hdp_cfloat_t operand_b;
  hdp_cfloat_t operand_c;

  always_comb begin
    operand_a = op_a_const ? op_const_a : ws_data_a;
    if (op_a_real) operand_a.im = FLOAT_ZERO;
    operand_b = op_b_const ? op_const_b : ws_data_b;
    if (op_b_real) operand_b.im = FLOAT_ZERO;
    if (op_b_neg) operand_b = '{im: operand_b.im ^ SIGN_BIT, re: operand_b.re ^ SIGN_BIT};
    operand_c = op_c_const ? op_const_c : ws_data_c;
    if (op_c_zero) operand_c = '0;
  end

  // COMPARE
  function automatic logic fp_less(input logic [FP_W-1:0] x, input logic [FP_W-1:0] y);
    logic x_nan;
    logic y_nan;
    x_nan = (x[30:23] == 8'hFF) && (x[22:0] != '0);
    y_nan = (y[30:23] == 8'hFF) && (y[22:0] != '0);
    if (x_nan || y_nan) fp_less = 1'b0;
    else if ((x[30:0] == '0) && (y[30:0] == '0)) fp_less = 1'b0;
    else if (x[31] != y[31]) fp_less = x[31];
    else if (x[31]) fp_less = x[30:0] > y[30:0];
    else fp_less = x[30:0] < y[30:0];
  endfunction

  function automatic logic fp_nan(input logic [FP_W-2:0] magnitude);
    fp_nan = (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != '0);
  endfunction

  logic flag_singular;
  logic flag_den_ok;
  logic flag_rose;
  logic flag_close;
  logic job_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_singular <= 1'b0;
      flag_den_ok <= 1'b0;
      flag_rose <= 1'b0;
      flag_close <= 1'b0;
    end else if (job_start) begin
      flag_singular <= 1'b0;
      flag_den_ok <= 1'b0;
      flag_rose <= 1'b0;
      flag_close <= 1'b0;
    end else if (op_valid) begin
      unique case (op_cmp)
        CMP_SING_GE: begin
          if (fp_nan(operand_a.re[FP_W-2:0]) || fp_less(operand_a.re, operand_b.re))
            flag_singular <= 1'b1;
        end
        CMP_DEN:   flag_den_ok <= fp_less(operand_b.re, operand_a.re);
        CMP_ROSE:  flag_rose <= fp_less(operand_b.re, operand_a.re);
        CMP_CLOSE: flag_close <= fp_less({1'b0, operand_a.re[30:0]}, operand_b.re);
        default:   ;
      endcase
    end
  end

  // COMPLEX FMA
  logic fma_in_valid;
  logic fma_conj;
  hdp_cfloat_t fma_a;
  hdp_cfloat_t fma_b;
  hdp_cfloat_t fma_c;
  logic fma_out_valid;
  hdp_cfloat_t fma_y;
  logic [WS_ADDR_W-1:0] fma_addr_d;
  logic fma_write;
  writeback_e fma_wb;

  always_ff @(posedge clk) begin
    if (!rst_n) fma_in_valid <= 1'b0;
    else fma_in_valid <= op_valid;
  end

  always_ff @(posedge clk) begin
    fma_conj <= op_a_conj;
    fma_a <= operand_a;
    fma_b <= operand_b;
    fma_c <= operand_c;
    fma_addr_d <= op_addr_d;
    fma_write <= op_write;
    fma_wb <= op_wb;
  end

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
  logic [LAT_CFMA-1:0][WS_ADDR_W-1:0] wb_addr_pipe;
  logic [LAT_CFMA-1:0] wb_write_pipe;
  logic [LAT_CFMA-1:0][1:0] wb_mode_pipe;

  always_ff @(posedge clk) begin
    wb_addr_pipe  <= {wb_addr_pipe[LAT_CFMA-2:0], fma_addr_d};
    wb_write_pipe <= {wb_write_pipe[LAT_CFMA-2:0], fma_write};
    wb_mode_pipe  <= {wb_mode_pipe[LAT_CFMA-2:0], fma_wb};
  end

  writeback_e wb_mode;
  hdp_cfloat_t wb_result;
  logic signed [9:0] seed_exp;

  always_comb begin
    wb_mode = writeback_e'(wb_mode_pipe[LAT_CFMA-1]);
    rsqrt_index = {~fma_y.re[23], fma_y.re[22:17]};
    recip_index = fma_y.re[22:17];
    seed_exp = '0;
    wb_result = fma_y;
    unique case (wb_mode)
      WB_RSQRT: begin
        seed_exp  = 10'sd126 - ((10'(fma_y.re[30:23]) - 10'sd127) >>> 1);
        wb_result = '{im: FLOAT_ZERO, re: {1'b0, seed_exp[7:0], rsqrt_frac}};
      end
      WB_RECIP: begin
        seed_exp = 10'sd253 - 10'(fma_y.re[30:23]);
        if (seed_exp < 10'sd1) wb_result = '{im: FLOAT_ZERO, re: FLOAT_ZERO};
        else wb_result = '{im: FLOAT_ZERO, re: {fma_y.re[31], seed_exp[7:0], recip_frac}};
      end
      default: ;
    endcase
  end

  logic wb_write;
  logic [WS_ADDR_W-1:0] wb_addr;
  logic wb_done;  // the result is in the working store

  assign wb_write = fma_out_valid && wb_write_pipe[LAT_CFMA-1];
  assign wb_addr  = wb_addr_pipe[LAT_CFMA-1];

  always_ff @(posedge clk) begin
    if (!rst_n) wb_done <= 1'b0;
    else wb_done <= fma_out_valid;
  end

  // Ops issued and not yet written; an instruction starts only when this is zero.
  logic [OUTSTANDING_W-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OUTSTANDING_W'(issue || lms_issue) - OUTSTANDING_W'(wb_done);
  end

  // EP REGISTER
  logic [FP_W-1:0] ep_value;

  always_ff @(posedge clk) begin
    if (wb_write && (wb_addr == ADDR_EP)) ep_value <= flag_den_ok ? wb_result.re : FLOAT_ZERO;
  end

  // COEFFICIENT STORE
  logic store_rd_en;
  hdp_cfloat_t store_rd_data;
  logic store_rd_identity;
  logic store_wr_en;
  logic load_pending;
  logic [NODE_W-1:0] load_index;
  logic [NODE_W-1:0] store_index;

  hdp_solve_store #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_COEFS(NUM_COEFS),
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
      .rd_index(move_index[NODE_W-1:0]),
      .rd_data(store_rd_data),
      .rd_identity(store_rd_identity),
      .wr_en(store_wr_en),
      .wr_lut(ui.lut),
      .wr_channel(run_channel[STORE_CH_W-1:0]),
      .wr_index(store_index),
      .wr_data(ws_data_a),
      .win(win)
  );

  // PASSES
  logic pass_start;
  logic pass_finished;
  logic pass_we;
  logic [WS_ADDR_W-1:0] pass_addr;
  hdp_cfloat_t pass_data;
  logic pass_pending;
  logic cancel;
  logic lms_start;
  logic lms_finished;
  logic lms_block_start;
  logic [CAP_LEN_W-1:0] lms_block_first;
  logic [CAP_LEN_W-1:0] lms_block_count;
  logic lms_block_busy;

  hdp_solve_pass #(
      .NUM_COEFS(NUM_COEFS)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .start(pass_start),
      .cancel(cancel),
      .pending(pass_pending),
      .with_ep(ui.flag),
      .ep_only(ui.pad),
      .basis_on_x(ui.basis_on_x),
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

  // WORKING STORE WRITE PORT
  always_comb begin
    ws_we = wb_write;
    ws_wr_addr = wb_addr;
    ws_wr_data = wb_result;
    if (pass_we) begin
      ws_we = 1'b1;
      ws_wr_addr = pass_addr;
      ws_wr_data = pass_data;
    end else if (load_pending) begin
      ws_we = 1'b1;
      ws_wr_addr = ui.lut ? {ROW_LMS_F[WS_ROW_W-1:1], load_index} :
          {ROW_P, load_index[COEF_INDEX_W-1:0]};
      if (!store_rd_identity) ws_wr_data = store_rd_data;
      else if (ui.lut || (load_index == '0)) ws_wr_data = '{im: FLOAT_ZERO, re: FLOAT_ONE};
      else ws_wr_data = '0;
    end
  end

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
  logic table_read_q;
  logic table_out_valid;
  logic [5:0] table_node_q;
  logic [5:0] table_node_out;
  logic [1:0] table_tap_q;
  logic [1:0] table_tap_out;
  logic table_replica;
  logic table_lut;
  logic signed [COEF_W-1:0] fixed_re;
  logic signed [COEF_W-1:0] fixed_im;

  hdp_solve_tofix u_tofix_re (
      .clk  (clk),
      .value(ws_data_a.re),
      .fixed(fixed_re)
  );

  hdp_solve_tofix u_tofix_im (
      .clk  (clk),
      .value(ws_data_a.im),
      .fixed(fixed_im)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_read_q <= 1'b0;
      table_out_valid <= 1'b0;
    end else begin
      table_read_q <= (state == SS_TABLE) && !cancel;
      table_out_valid <= table_read_q && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    table_node_q <= ui.lut ? move_lut_node : move_node;
    table_tap_q <= ui.lut ? 2'd0 : move_tap;
    table_node_out <= table_node_q;
    table_tap_out <= table_tap_q;
  end

  assign tbl_wr.valid = table_out_valid;
  assign tbl_wr.replica = table_replica;
  assign tbl_wr.channel = run_channel;
  assign tbl_wr.stage = table_lut ? STAGE_LUT : STAGE_POLY;
  assign tbl_wr.tap = table_tap_out;
  assign tbl_wr.node = table_node_out;
  assign tbl_wr.data = '{q: fixed_im, i: fixed_re};

  // SEQUENCER
  hdp_solve_seq #(
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .ITER_W(ITER_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_req(job.req),
      .job_kind(job.job.kind),
      .job_abort(job.abort),
      .job_start(job_start),
      .cancel(cancel),
      .done(job.done),
      .status(job.status),
      .state(state),
      .ui(ui),
      .outstanding_zero(outstanding == '0),
      .pass_finished(pass_finished),
      .pass_pending(pass_pending),
      .flag_singular(flag_singular),
      .flag_rose(flag_rose),
      .run_verify(run_verify),
      .run_mode(run_mode),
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
      lambda <= {1'b0, 8'd127 - {2'b00, job.job.exponent}, 23'd0};
    end
  end

  assign job.ready = state == SS_IDLE;
  assign job.busy = state != SS_IDLE;
  assign job.ep = ep_value;
  assign job.ep_rose = flag_rose;
  assign job.ep_close = flag_close && run_ep_prev_valid;

endmodule
