// Normalised correlation peak of the delay search, its acceptance test, and fraction residuals.
module hdp_align_peak
  import hdp_pkg::*;
#(
    parameter int unsigned LAGS = ALIGN_LAGS_PER_PASS,
    parameter int unsigned COV_W = 58,
    parameter int unsigned RESID_W = 88
) (
    input logic clk,
    input logic rst_n,

    input logic                 clear,     // new job
    input logic [CAP_LEN_W-1:0] corr_len,
    input logic [          6:0] win,
    /* verilator lint_off UNUSEDSIGNAL */  // the peak test keeps 15 fraction bits
    input logic [     FP_W-1:0] min_peak,
    /* verilator lint_on UNUSEDSIGNAL */

    // one bank of lag sums
    output logic                         ready,
    input  logic                         load,
    input  logic signed [     7:0]       first_lag,
    input  logic        [     3:0]       lag_count,
    input  logic        [    27:0]       sum_x,
    input  logic        [    42:0]       sum_xx,
    input  logic        [LAGS-1:0][27:0] sum_y,
    input  logic        [LAGS-1:0][42:0] sum_yy,
    input  logic        [LAGS-1:0][42:0] sum_xy,

    // verdict after the last bank
    input  logic                    finish,
    output logic                    result_valid,  // pulse
    output logic                    result_ok,
    output logic signed [      7:0] best_lag,
    output logic signed [COV_W-1:0] cov_minus,
    output logic signed [COV_W-1:0] cov_zero,
    output logic signed [COV_W-1:0] cov_plus,

    // residual S E - |C|^2 of one fraction probe, while the search is idle
    input  logic                      probe_load,
    input  logic        [       47:0] probe_s,
    input  logic        [       39:0] probe_e,
    input  logic signed [       45:0] probe_c_re,
    input  logic signed [       45:0] probe_c_im,
    output logic                      probe_valid,    // pulse
    output logic        [RESID_W-1:0] probe_residual
);

  localparam int unsigned MUL_W = 64;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned EXP_W = 10;
  localparam int unsigned BITS_W = 7;

  typedef enum logic [4:0] {
    PK_IDLE,
    PK_V_PRODUCT,
    PK_V_SQUARE,
    PK_A_PRODUCT,
    PK_A_CROSS,
    PK_B_PRODUCT,
    PK_B_SQUARE,
    PK_CANDIDATE,
    PK_SQUARE_A,
    PK_LEFT,
    PK_RIGHT,
    PK_COMPARE,
    PK_NEXT,
    PK_VERDICT,
    PK_PEAK_SQUARE,
    PK_PEAK_VB,
    PK_PEAK_PRODUCT,
    PK_PEAK_COMPARE,
    PK_PROBE_SE,
    PK_PROBE_RE,
    PK_PROBE_IM,
    PK_PROBE_DONE
  } peak_state_e;

  typedef logic signed [EXP_W-1:0] exponent_t;

  peak_state_e state_q;

  // bank copy
  logic [27:0] sum_x_q;
  logic [42:0] sum_xx_q;
  logic [LAGS-1:0][27:0] sum_y_q;
  logic [LAGS-1:0][42:0] sum_yy_q;
  logic [LAGS-1:0][42:0] sum_xy_q;
  logic [3:0] lag_count_q;
  logic [2:0] slot_q;
  logic signed [7:0] lag_q;
  logic need_v_q;

  // multiplier
  logic mul_start;
  logic [MUL_W-1:0] mul_a;
  logic [MUL_W-1:0] mul_b;
  logic mul_done;
  logic [2*MUL_W-1:0] mul_product;
  logic mul_busy_q;

  // lag values
  logic [COV_W-1:0] first_product_q;
  logic signed [COV_W-1:0] v_q;
  logic signed [COV_W-1:0] a_q;
  logic signed [COV_W-1:0] b_q;
  logic signed [COV_W-1:0] previous_a_q;
  logic [MANT_W-1:0] ma_q;
  logic [MANT_W-1:0] mb_q;
  exponent_t ea_q;
  exponent_t eb_q;
  logic [MANT_W-1:0] sqa_q;
  logic [2*MANT_W-1:0] left_q;
  logic [2*MANT_W-1:0] right_q;

  // best lag
  logic have_best_q;
  logic need_next_q;
  logic [MANT_W-1:0] best_mb_q;
  exponent_t best_ea_q;
  exponent_t best_eb_q;
  logic [MANT_W-1:0] best_sqa_q;

  // peak test
  logic [MANT_W-1:0] mv_q;
  exponent_t ev_q;
  logic [MANT_W-1:0] sqp_q;
  logic [MANT_W-1:0] vb_q;
  logic [MANT_W-1:0] peak_mantissa;
  exponent_t peak_exponent;
  logic [7:0] biased;

  // fraction probe
  logic [47:0] probe_s_q;
  logic [39:0] probe_e_q;
  logic [45:0] probe_re_abs_q;
  logic [45:0] probe_im_abs_q;
  logic signed [RESID_W+5:0] residual_q;  // room for S E - re^2 before im^2 comes off

  logic [MANT_W-1:0] nf_a_m;
  logic [MANT_W-1:0] nf_b_m;
  exponent_t nf_a_e;
  exponent_t nf_b_e;
  logic [MANT_W-1:0] nf_v_m;
  exponent_t nf_v_e;

  // Bit length of a positive value.
  function automatic logic [BITS_W-1:0] bit_length(input logic [COV_W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < COV_W; i++) begin
      if (value[i]) bit_length = BITS_W'(i + 1);
    end
  endfunction

  // Short float form: 16-bit mantissa with its top bit set, truncated.
  function automatic void short_float(input logic [COV_W-1:0] value, output logic [MANT_W-1:0] m,
                                      output exponent_t e);
    logic [BITS_W-1:0] length;
    length = bit_length(value);
    e = exponent_t'(length) - exponent_t'(MANT_W);
    if (length >= BITS_W'(MANT_W)) m = MANT_W'(value >> (length - BITS_W'(MANT_W)));
    else m = MANT_W'(value << (BITS_W'(MANT_W) - length));
  endfunction

  // Exact test of left * 2^el >= right * 2^er for non-zero 32-bit mantissas.
  function automatic logic at_least(input logic [2*MANT_W-1:0] left, input exponent_t el,
                                    input logic [2*MANT_W-1:0] right, input exponent_t er);
    exponent_t top_left;
    exponent_t top_right;
    logic [4*MANT_W-1:0] wide_left;
    logic [4*MANT_W-1:0] wide_right;
    top_left  = el + exponent_t'(bit_length(COV_W'(left)));
    top_right = er + exponent_t'(bit_length(COV_W'(right)));
    if (top_left != top_right) return top_left > top_right;
    wide_left  = (4 * MANT_W)'(left);
    wide_right = (4 * MANT_W)'(right);
    if (el > er) wide_left = wide_left << (el - er);
    else wide_right = wide_right << (er - el);
    return wide_left >= wide_right;
  endfunction

  assign ready = (state_q == PK_IDLE);

  always_comb begin
    short_float(a_q, nf_a_m, nf_a_e);
    short_float(b_q, nf_b_m, nf_b_e);
    short_float(v_q, nf_v_m, nf_v_e);
  end

  assign biased = min_peak[30:23];
  assign peak_mantissa = {1'b1, min_peak[22:8]};
  assign peak_exponent = exponent_t'(biased) - exponent_t'(142);

  // MULTIPLIER
  hdp_align_mul #(
      .WIDTH(MUL_W)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .start(mul_start),
      .a(mul_a),
      .b(mul_b),
      .done(mul_done),
      .product(mul_product)
  );

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (state_q)
      PK_V_PRODUCT: begin
        mul_a = MUL_W'(corr_len);
        mul_b = MUL_W'(sum_xx_q);
      end
      PK_V_SQUARE: begin
        mul_a = MUL_W'(sum_x_q);
        mul_b = MUL_W'(sum_x_q);
      end
      PK_A_PRODUCT: begin
        mul_a = MUL_W'(corr_len);
        mul_b = MUL_W'(sum_xy_q[slot_q]);
      end
      PK_A_CROSS: begin
        mul_a = MUL_W'(sum_x_q);
        mul_b = MUL_W'(sum_y_q[slot_q]);
      end
      PK_B_PRODUCT: begin
        mul_a = MUL_W'(corr_len);
        mul_b = MUL_W'(sum_yy_q[slot_q]);
      end
      PK_B_SQUARE: begin
        mul_a = MUL_W'(sum_y_q[slot_q]);
        mul_b = MUL_W'(sum_y_q[slot_q]);
      end
      PK_SQUARE_A: begin
        mul_a = MUL_W'(ma_q);
        mul_b = MUL_W'(ma_q);
      end
      PK_LEFT: begin
        mul_a = MUL_W'(sqa_q);
        mul_b = MUL_W'(best_mb_q);
      end
      PK_RIGHT: begin
        mul_a = MUL_W'(best_sqa_q);
        mul_b = MUL_W'(mb_q);
      end
      PK_PEAK_SQUARE: begin
        mul_a = MUL_W'(peak_mantissa);
        mul_b = MUL_W'(peak_mantissa);
      end
      PK_PEAK_VB: begin
        mul_a = MUL_W'(mv_q);
        mul_b = MUL_W'(best_mb_q);
      end
      PK_PEAK_PRODUCT: begin
        mul_a = MUL_W'(sqp_q);
        mul_b = MUL_W'(vb_q);
      end
      PK_PROBE_SE: begin
        mul_a = MUL_W'(probe_s_q);
        mul_b = MUL_W'(probe_e_q);
      end
      PK_PROBE_RE: begin
        mul_a = MUL_W'(probe_re_abs_q);
        mul_b = MUL_W'(probe_re_abs_q);
      end
      PK_PROBE_IM: begin
        mul_a = MUL_W'(probe_im_abs_q);
        mul_b = MUL_W'(probe_im_abs_q);
      end
      default: ;
    endcase
  end

  assign mul_start = !mul_busy_q && !mul_done &&
                     (state_q inside {PK_V_PRODUCT, PK_V_SQUARE, PK_A_PRODUCT, PK_A_CROSS,
                                      PK_B_PRODUCT, PK_B_SQUARE, PK_SQUARE_A, PK_LEFT, PK_RIGHT,
                                      PK_PEAK_SQUARE, PK_PEAK_VB, PK_PEAK_PRODUCT, PK_PROBE_SE,
                                      PK_PROBE_RE, PK_PROBE_IM});

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PK_IDLE;
      mul_busy_q <= 1'b0;
      need_v_q <= 1'b0;
      have_best_q <= 1'b0;
      need_next_q <= 1'b0;
      result_valid <= 1'b0;
      result_ok <= 1'b0;
      probe_valid <= 1'b0;
    end else begin
      result_valid <= 1'b0;
      probe_valid  <= 1'b0;
      if (mul_start) mul_busy_q <= 1'b1;
      if (mul_done) mul_busy_q <= 1'b0;

      if (clear) begin
        need_v_q <= 1'b1;
        have_best_q <= 1'b0;
        need_next_q <= 1'b0;
      end

      case (state_q)
        PK_IDLE: begin
          if (load) begin
            state_q  <= need_v_q ? PK_V_PRODUCT : PK_A_PRODUCT;
            need_v_q <= 1'b0;
          end else if (finish) begin
            state_q <= PK_VERDICT;
          end else if (probe_load) begin
            state_q <= PK_PROBE_SE;
          end
        end

        PK_V_PRODUCT: if (mul_done) state_q <= PK_V_SQUARE;
        PK_V_SQUARE:  if (mul_done) state_q <= PK_A_PRODUCT;
        PK_A_PRODUCT: if (mul_done) state_q <= PK_A_CROSS;
        PK_A_CROSS:   if (mul_done) state_q <= PK_B_PRODUCT;
        PK_B_PRODUCT: if (mul_done) state_q <= PK_B_SQUARE;
        PK_B_SQUARE:  if (mul_done) state_q <= PK_CANDIDATE;

        PK_CANDIDATE: begin
          if (need_next_q) begin
            cov_plus <= a_q;
            need_next_q <= 1'b0;
          end
          ma_q <= nf_a_m;
          ea_q <= nf_a_e;
          mb_q <= nf_b_m;
          eb_q <= nf_b_e;
          state_q <= (a_q > 0 && b_q > 0) ? PK_SQUARE_A : PK_NEXT;
        end

        PK_SQUARE_A: if (mul_done) state_q <= have_best_q ? PK_LEFT : PK_COMPARE;
        PK_LEFT: if (mul_done) state_q <= PK_RIGHT;
        PK_RIGHT: if (mul_done) state_q <= PK_COMPARE;

        PK_COMPARE: begin
          // Strictly larger replaces, so a tie keeps the lower lag.
          if (!have_best_q || !at_least(
                  right_q, (best_ea_q <<< 1) + eb_q, left_q, (ea_q <<< 1) + best_eb_q
              )) begin
            have_best_q <= 1'b1;
            need_next_q <= 1'b1;
            best_lag <= lag_q;
            best_mb_q <= mb_q;
            best_ea_q <= ea_q;
            best_eb_q <= eb_q;
            best_sqa_q <= sqa_q;
            cov_minus <= previous_a_q;
            cov_zero <= a_q;
          end
          state_q <= PK_NEXT;
        end

        PK_NEXT: begin
          state_q <= (4'(slot_q) + 1'b1 == lag_count_q) ? PK_IDLE : PK_A_PRODUCT;
        end

        PK_VERDICT: begin
          mv_q <= nf_v_m;
          ev_q <= nf_v_e;
          if (v_q == '0 || !have_best_q || best_lag == -$signed(
                  {1'b0, win}
              ) - 8'sd1 || best_lag == $signed(
                  {1'b0, win}
              ) + 8'sd1) begin
            result_valid <= 1'b1;
            result_ok <= 1'b0;
            state_q <= PK_IDLE;
          end else if (min_peak[31] || biased < 8'd64) begin
            result_valid <= 1'b1;
            result_ok <= 1'b1;
            state_q <= PK_IDLE;
          end else if (biased == 8'd255) begin
            result_valid <= 1'b1;
            result_ok <= 1'b0;
            state_q <= PK_IDLE;
          end else begin
            state_q <= PK_PEAK_SQUARE;
          end
        end

        PK_PEAK_SQUARE: if (mul_done) state_q <= PK_PEAK_VB;
        PK_PEAK_VB: if (mul_done) state_q <= PK_PEAK_PRODUCT;
        PK_PEAK_PRODUCT: if (mul_done) state_q <= PK_PEAK_COMPARE;

        PK_PROBE_SE: if (mul_done) state_q <= PK_PROBE_RE;
        PK_PROBE_RE: if (mul_done) state_q <= PK_PROBE_IM;
        PK_PROBE_IM: if (mul_done) state_q <= PK_PROBE_DONE;

        PK_PROBE_DONE: begin
          probe_valid <= 1'b1;
          state_q <= PK_IDLE;
        end

        PK_PEAK_COMPARE: begin
          result_valid <= 1'b1;
          result_ok <= at_least(
              {
                best_sqa_q, 16'd0
              },
              best_ea_q <<< 1,
              right_q,
              (peak_exponent <<< 1) + ev_q + best_eb_q + exponent_t'(32)
          );
          state_q <= PK_IDLE;
        end

        default: state_q <= PK_IDLE;
      endcase

      // An aborted job may leave a bank half done.
      if (clear) state_q <= PK_IDLE;
    end
  end

  // The residual is never negative, because |C|^2 <= S E holds exactly for integer sums.
  assign probe_residual = RESID_W'(residual_q);

  // DATA
  always_ff @(posedge clk) begin
    if (state_q == PK_IDLE && probe_load) begin
      probe_s_q <= probe_s;
      probe_e_q <= probe_e;
      probe_re_abs_q <= probe_c_re < 0 ? 46'(-probe_c_re) : 46'(probe_c_re);
      probe_im_abs_q <= probe_c_im < 0 ? 46'(-probe_c_im) : 46'(probe_c_im);
    end

    if (state_q == PK_IDLE && load) begin
      sum_x_q <= sum_x;
      sum_xx_q <= sum_xx;
      sum_y_q <= sum_y;
      sum_yy_q <= sum_yy;
      sum_xy_q <= sum_xy;
      lag_count_q <= lag_count;
      lag_q <= first_lag;
      slot_q <= '0;
    end else if (state_q == PK_NEXT) begin
      previous_a_q <= a_q;
      lag_q <= lag_q + 1'b1;
      slot_q <= slot_q + 1'b1;
    end

    if (mul_done) begin
      case (state_q)
        PK_V_PRODUCT, PK_A_PRODUCT, PK_B_PRODUCT: first_product_q <= COV_W'(mul_product);
        PK_V_SQUARE: v_q <= $signed(first_product_q) - $signed(COV_W'(mul_product));
        PK_A_CROSS: a_q <= $signed(first_product_q) - $signed(COV_W'(mul_product));
        PK_B_SQUARE: b_q <= $signed(first_product_q) - $signed(COV_W'(mul_product));
        PK_SQUARE_A: sqa_q <= MANT_W'(mul_product >> MANT_W);
        PK_LEFT: left_q <= (2 * MANT_W)'(mul_product);
        PK_RIGHT: right_q <= (2 * MANT_W)'(mul_product);
        PK_PEAK_SQUARE: sqp_q <= MANT_W'(mul_product >> MANT_W);
        PK_PEAK_VB: vb_q <= MANT_W'(mul_product >> MANT_W);
        PK_PEAK_PRODUCT: right_q <= (2 * MANT_W)'(mul_product);
        PK_PROBE_SE: residual_q <= (RESID_W + 6)'(mul_product);
        PK_PROBE_RE: residual_q <= residual_q - (RESID_W + 6)'(mul_product);
        PK_PROBE_IM: residual_q <= residual_q - (RESID_W + 6)'(mul_product);
        default: ;
      endcase
    end
  end

endmodule
