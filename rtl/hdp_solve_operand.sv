// Operand register, operand selection and flag compares ahead of the solver's complex FMA.
module hdp_solve_operand
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    job_start,
    input logic                    issue,
    /* verilator lint_off UNUSEDSIGNAL */  // the operand flags are the only fields read here
    input uinstr_t                 ui,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    c_zero,     // zero addend on the first k pass
    input logic    [     FP_W-1:0] const_a,
    input logic    [     FP_W-1:0] const_b,
    input logic    [     FP_W-1:0] const_c,
    input logic    [WS_ADDR_W-1:0] addr_d,

    input logic                        lms_issue,
    input logic                        lms_a_sample,
    input logic                        lms_b_sample,
    input logic                        lms_c_sample,
    input hdp_cfloat_t                 lms_value_a,
    input hdp_cfloat_t                 lms_value_b,
    input hdp_cfloat_t                 lms_value_c,
    input logic                        lms_a_conj,
    input logic                        lms_b_neg,
    input logic        [WS_ADDR_W-1:0] lms_addr_d,

    input hdp_cfloat_t ws_data_a,
    input hdp_cfloat_t ws_data_b,
    input hdp_cfloat_t ws_data_c,

    output logic flag_singular,
    output logic flag_den_ok,
    output logic flag_rose,
    output logic flag_close,

    output logic                        fma_in_valid,
    output logic                        fma_conj,
    output hdp_cfloat_t                 fma_a,
    output hdp_cfloat_t                 fma_b,
    output hdp_cfloat_t                 fma_c,
    output logic        [WS_ADDR_W-1:0] fma_addr_d,
    output logic                        fma_write,
    output writeback_e                  fma_wb
);

  localparam logic [FP_W-1:0] SIGN_BIT = 32'h8000_0000;

  // OPERAND REGISTER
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
      op_c_zero <= c_zero;
      op_const_a <= '{im: FLOAT_ZERO, re: const_a};
      op_const_b <= '{im: FLOAT_ZERO, re: const_b};
      op_const_c <= '{im: FLOAT_ZERO, re: const_c};
      op_addr_d <= addr_d;
    end
  end

  // OPERAND SELECT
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

  // Infinity and NaN carry the largest magnitude codes, so one unsigned compare of the magnitude
  // bits against a finite limit also catches them.
  function automatic logic fp_outside(input hdp_cfloat_t value, input logic [FP_W-2:0] limit);
    fp_outside = (value.re[FP_W-2:0] >= limit) || (value.im[FP_W-2:0] >= limit);
  endfunction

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
        CMP_RANGE: if (fp_outside(operand_a, operand_b.re[FP_W-2:0])) flag_singular <= 1'b1;
        default:   ;
      endcase
    end
  end

  // FMA INPUT REGISTER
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

endmodule
