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

  // PRODUCTS
  always_ff @(posedge clk) begin
    product_ii <= excess.i * tap.i;
    product_qq <= excess.q * tap.q;
    product_iq <= excess.i * tap.q;
    product_qi <= excess.q * tap.i;
  end

  // COMBINE AND ROUND
  assign term_i = TERM_W'((SUM_W'(product_ii) - SUM_W'(product_qq) + HALF) >>> TAP_FRAC);
  assign term_q = TERM_W'((SUM_W'(product_iq) + SUM_W'(product_qi) + HALF) >>> TAP_FRAC);

endmodule
