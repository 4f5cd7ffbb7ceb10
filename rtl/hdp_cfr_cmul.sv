// Complex product of an excess and a pulse tap, rounded to sample units.
module hdp_cfr_cmul
  import hdp_pkg::*;
#(
    parameter int unsigned TERM_W = 19
) (
    input  logic                     clk,
    input  hdp_iq_t                  excess,
    input  hdp_iq_t                  tap,     // one = 2^14
    output logic signed [TERM_W-1:0] term_i,  // from the products of the previous cycle
    output logic signed [TERM_W-1:0] term_q
);

  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned TAP_FRAC = SAMPLE_FRAC - 1;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (TAP_FRAC - 1);

  logic signed [PRODUCT_W-1:0] product_ii;
  logic signed [PRODUCT_W-1:0] product_qq;
  logic signed [PRODUCT_W-1:0] product_iq;
  logic signed [PRODUCT_W-1:0] product_qi;
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;

  // PRODUCTS
  assign product_ii = excess.i * tap.i;
  assign product_qq = excess.q * tap.q;
  assign product_iq = excess.i * tap.q;
  assign product_qi = excess.q * tap.i;

  // COMBINE AND ROUND
  // The two products of a part and the rounding constant are summed in the multiply cycle, where
  // they share one adder tree, so that the cycle after it holds no carry chain in front of the
  // term registers of the pulse generators.
  always_ff @(posedge clk) begin
    sum_i <= SUM_W'(product_ii) - SUM_W'(product_qq) + HALF;
    sum_q <= SUM_W'(product_iq) + SUM_W'(product_qi) + HALF;
  end

  assign term_i = TERM_W'(sum_i >>> TAP_FRAC);
  assign term_q = TERM_W'(sum_q >>> TAP_FRAC);

endmodule
