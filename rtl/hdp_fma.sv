// Binary32 fused multiply-add, y = a * b + c with one rounding to nearest even.
module hdp_fma
  import hdp_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    input  logic [FP_W-1:0] a,
    input  logic [FP_W-1:0] b,
    input  logic [FP_W-1:0] c,
    output logic            out_valid,
    output logic [FP_W-1:0] y
);

  localparam int unsigned MANT_W = 24;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned HALF_W = MANT_W / 2;
  localparam int unsigned SUM_W = 76;  // window bit 0 is the sticky position
  localparam int unsigned ALIGN_W = 2 * SUM_W - 1;
  localparam int unsigned LZC_W = 7;
  localparam int unsigned EXP_W = 12;  // signed, covers every intermediate exponent
  localparam int unsigned SHIFT_MAX = 127;
  localparam logic [FP_W-1:0] QNAN = 32'h7FC0_0000;

  typedef logic signed [EXP_W-1:0] exp_t;

  typedef struct packed {
    logic sign;
    logic zero;
    logic infinity;
    logic nan;
    logic [MANT_W-1:0] mant;  // normalised, hidden bit at the top
    exp_t exp;  // unbiased by the subnormal shift, biased by 127
  } operand_t;

  typedef struct packed {
    logic nan;
    logic infinity;
    logic infinity_sign;
    logic zero_sign;  // sign of an exactly zero result
  } special_t;

  // HELPERS
  function automatic logic [LZC_W-1:0] lzc_mant(input logic [MANT_W-1:0] value);
    lzc_mant = LZC_W'(MANT_W);
    for (int bit_index = 0; bit_index < MANT_W; bit_index++) begin
      if (value[bit_index]) lzc_mant = LZC_W'(MANT_W - 1 - bit_index);
    end
  endfunction

  function automatic logic [LZC_W-1:0] lzc_sum(input logic [SUM_W-1:0] value);
    lzc_sum = LZC_W'(SUM_W);
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (value[bit_index]) lzc_sum = LZC_W'(SUM_W - 1 - bit_index);
    end
  endfunction

  function automatic operand_t unpack(input logic [FP_W-1:0] value);
    logic [7:0] field;
    logic [22:0] frac;
    logic [MANT_W-1:0] mant;
    logic [LZC_W-1:0] shift;
    field = value[30:23];
    frac = value[22:0];
    mant = {field != 8'd0, frac};
    shift = lzc_mant(mant);
    unpack.sign = value[31];
    unpack.zero = (field == 8'd0) && (frac == '0);
    unpack.infinity = (field == 8'hFF) && (frac == '0);
    unpack.nan = (field == 8'hFF) && (frac != '0);
    unpack.mant = mant << shift;
    unpack.exp = exp_t'({1'b0, field | {7'd0, field == 8'd0}}) - exp_t'({1'b0, shift});
  endfunction

  // STAGE 1: UNPACK AND NORMALISE SUBNORMALS
  operand_t op_a;
  operand_t op_b;
  operand_t op_c;
  exp_t prod_exp;
  exp_t align_shift;
  special_t special;

  always_comb begin
    op_a = unpack(a);
    op_b = unpack(b);
    op_c = unpack(c);
    prod_exp = op_a.exp + op_b.exp - exp_t'(127);
    align_shift = prod_exp - op_c.exp + exp_t'(27);

    special.nan = op_a.nan || op_b.nan || op_c.nan || (op_a.infinity && op_b.zero) ||
        (op_a.zero && op_b.infinity) ||
        ((op_a.infinity || op_b.infinity) && op_c.infinity && (op_a.sign ^ op_b.sign ^ op_c.sign));
    special.infinity = op_a.infinity || op_b.infinity || op_c.infinity;
    special.infinity_sign = (op_a.infinity || op_b.infinity) ? op_a.sign ^ op_b.sign : op_c.sign;
    special.zero_sign = (op_a.zero || op_b.zero) && op_c.zero && (op_a.sign ^ op_b.sign) && op_c.sign;
  end

  logic [MANT_W-1:0] s1_mant_a;
  logic [MANT_W-1:0] s1_mant_b;
  logic [MANT_W-1:0] s1_mant_c;
  logic s1_prod_sign;
  logic s1_add_sign;
  logic s1_prod_zero;
  logic s1_add_zero;
  exp_t s1_prod_exp;
  exp_t s1_add_exp;
  exp_t s1_align_shift;
  special_t s1_special;

  always_ff @(posedge clk) begin
    s1_mant_a <= op_a.mant;
    s1_mant_b <= op_b.mant;
    s1_mant_c <= op_c.mant;
    s1_prod_sign <= op_a.sign ^ op_b.sign;
    s1_add_sign <= op_c.sign;
    s1_prod_zero <= op_a.zero || op_b.zero;
    s1_add_zero <= op_c.zero;
    s1_prod_exp <= prod_exp;
    s1_add_exp <= op_c.exp;
    s1_align_shift <= align_shift;
    s1_special <= special;
  end

  // STAGE 2: PARTIAL PRODUCTS AND ADDEND ALIGNMENT
  // The addend dominates when the product lies wholly below the addend's guard bits. The product
  // then stays in its own place and only acts as a sticky term, which rounds the same.
  logic add_dominant;
  logic [6:0] shift_amount;
  logic [ALIGN_W-1:0] addend_wide;
  logic [SUM_W-1:0] addend;
  exp_t norm_limit;

  always_comb begin
    add_dominant = s1_prod_zero || (!s1_add_zero && (s1_align_shift <= 0));
    if (add_dominant) shift_amount = '0;
    else if (s1_align_shift > exp_t'(SHIFT_MAX)) shift_amount = 7'(SHIFT_MAX);
    else shift_amount = s1_align_shift[6:0];

    addend_wide = {1'b0, s1_mant_c, (ALIGN_W - MANT_W - 1)'(0)} >> shift_amount;
    addend = {addend_wide[ALIGN_W-1-:SUM_W-1], |addend_wide[SUM_W-1:0]};

    // biased exponent of window bit 75 minus one
    norm_limit = add_dominant ? s1_add_exp : s1_prod_exp + exp_t'(27);
  end

  logic [MANT_W+HALF_W-1:0] s2_prod_low;
  logic [MANT_W+HALF_W-1:0] s2_prod_high;
  logic [SUM_W-1:0] s2_addend;
  logic s2_subtract;
  logic s2_prod_sign;
  logic s2_add_sign;
  exp_t s2_norm_limit;
  special_t s2_special;

  always_ff @(posedge clk) begin
    s2_prod_low <= s1_mant_a * s1_mant_b[HALF_W-1:0];
    s2_prod_high <= s1_mant_a * s1_mant_b[MANT_W-1:HALF_W];
    s2_addend <= addend;
    s2_subtract <= s1_prod_sign ^ s1_add_sign;
    s2_prod_sign <= s1_prod_sign;
    s2_add_sign <= s1_add_sign;
    s2_norm_limit <= norm_limit;
    s2_special <= s1_special;
  end

  // STAGE 3: PRODUCT SUM
  logic [PROD_W-1:0] s3_product;
  logic [SUM_W-1:0] s3_addend;
  logic s3_subtract;
  logic s3_prod_sign;
  logic s3_add_sign;
  exp_t s3_norm_limit;
  special_t s3_special;

  always_ff @(posedge clk) begin
    s3_product <= {s2_prod_high, (HALF_W)'(0)} + PROD_W'(s2_prod_low);
    s3_addend <= s2_addend;
    s3_subtract <= s2_subtract;
    s3_prod_sign <= s2_prod_sign;
    s3_add_sign <= s2_add_sign;
    s3_norm_limit <= s2_norm_limit;
    s3_special <= s2_special;
  end

  // STAGE 4: ADDITION
  // Both differences are formed side by side and the next stage picks one, so the magnitude needs
  // no negation and the late sign of the sum drives no wide select in this stage.
  logic [SUM_W-1:0] product_window;
  logic [  SUM_W:0] forward;
  logic [SUM_W-1:0] reverse;

  always_comb begin
    product_window = {(SUM_W - PROD_W - 1)'(0), s3_product, 1'b0};
    if (s3_subtract) forward = {1'b0, s3_addend} - {1'b0, product_window};
    else forward = {1'b0, s3_addend} + {1'b0, product_window};
    reverse = product_window - s3_addend;
  end

  logic [SUM_W:0] s4_forward;
  logic [SUM_W-1:0] s4_reverse;
  logic s4_subtract;
  logic s4_prod_sign;
  logic s4_add_sign;
  exp_t s4_norm_limit;
  special_t s4_special;

  always_ff @(posedge clk) begin
    s4_forward <= forward;
    s4_reverse <= reverse;
    s4_subtract <= s3_subtract;
    s4_prod_sign <= s3_prod_sign;
    s4_add_sign <= s3_add_sign;
    s4_norm_limit <= s3_norm_limit;
    s4_special <= s3_special;
  end

  // STAGE 5: MAGNITUDE, LEADING ZEROS AND SHIFT DISTANCE
  // A result below the normal range is shifted left only as far as exponent 1 allows, or right
  // when the window sits wholly below it, so rounding always happens at window bit 52.
  logic negative;
  logic [SUM_W-1:0] magnitude;
  logic [LZC_W-1:0] lzc;
  exp_t lzc_signed;
  logic [6:0] left_amount;
  logic [6:0] right_amount;
  logic shift_right;
  exp_t result_exp;

  always_comb begin
    negative = s4_subtract && s4_forward[SUM_W];
    magnitude = negative ? s4_reverse : s4_forward[SUM_W-1:0];
    lzc = negative ? lzc_sum(s4_reverse) : lzc_sum(s4_forward[SUM_W-1:0]);
    lzc_signed = exp_t'({1'b0, lzc});
    left_amount = '0;
    right_amount = '0;
    shift_right = 1'b0;
    result_exp = '0;
    if (s4_norm_limit >= lzc_signed) begin
      left_amount = lzc;
      result_exp  = s4_norm_limit - lzc_signed + exp_t'(1);
    end else if (s4_norm_limit >= 0) begin
      left_amount = s4_norm_limit[6:0];
    end else begin
      shift_right = 1'b1;
      if (s4_norm_limit < -exp_t'(SUM_W)) right_amount = 7'(SUM_W);
      else right_amount = 7'(-s4_norm_limit);
    end
  end

  logic [SUM_W-1:0] s5_magnitude;
  logic [6:0] s5_left_amount;
  logic [6:0] s5_right_amount;
  logic s5_shift_right;
  exp_t s5_exp;
  logic s5_sign;
  logic s5_zero;
  special_t s5_special;

  always_ff @(posedge clk) begin
    s5_magnitude <= magnitude;
    s5_left_amount <= left_amount;
    s5_right_amount <= right_amount;
    s5_shift_right <= shift_right;
    s5_exp <= result_exp;
    s5_sign <= negative ? s4_prod_sign : s4_add_sign;
    s5_zero <= magnitude == '0;
    s5_special <= s4_special;
  end

  // STAGE 6: NORMALISE
  /* verilator lint_off UNUSEDSIGNAL */  // bit 75 is the hidden bit, implied by the exponent
  logic [SUM_W-1:0] normalised;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SUM_W-1:0] right_kept;
  logic [SUM_W-1:0] right_lost;

  always_comb begin
    {right_kept, right_lost} = {s5_magnitude, (SUM_W)'(0)} >> s5_right_amount;
    normalised = s5_shift_right ? right_kept : s5_magnitude << s5_left_amount;
  end

  logic [SUM_W-2:0] s6_normalised;  // hidden bit dropped
  logic s6_sticky;
  exp_t s6_exp;
  logic s6_sign;
  logic s6_zero;
  special_t s6_special;

  always_ff @(posedge clk) begin
    s6_normalised <= normalised[SUM_W-2:0];
    s6_sticky <= s5_shift_right && (|right_lost);
    s6_exp <= s5_exp;
    s6_sign <= s5_sign;
    s6_zero <= s5_zero;
    s6_special <= s5_special;
  end

  // STAGE 7: ROUND AND PACK
  // A carry out of the fraction lands in the exponent field, which also covers subnormal to
  // normal and the largest finite value to infinity.
  logic round_bit;
  logic sticky;
  logic round_up;
  logic [30:0] body;
  logic [FP_W-1:0] result;

  always_comb begin
    round_bit = s6_normalised[51];
    sticky = (|s6_normalised[50:0]) || s6_sticky;
    round_up = round_bit && (sticky || s6_normalised[52]);
    body = {s6_exp[7:0], s6_normalised[74:52]} + 31'(round_up);

    if (s6_special.nan) result = QNAN;
    else if (s6_special.infinity) result = {s6_special.infinity_sign, 8'hFF, 23'd0};
    else if (s6_zero) result = {s6_special.zero_sign, 31'd0};
    else if (s6_exp >= exp_t'(255)) result = {s6_sign, 8'hFF, 23'd0};
    else result = {s6_sign, body};
  end

  always_ff @(posedge clk) begin
    y <= result;
  end

  // VALID PIPELINE
  logic [LAT_FMA-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LAT_FMA-2:0], in_valid};
  end

  assign out_valid = valid_pipe[LAT_FMA-1];

endmodule
