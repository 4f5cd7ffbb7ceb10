// Full-precision complex product of a sample and a table gain, two stages.
module hdp_lut_cmul
  import hdp_pkg::*;
#(
    parameter int unsigned PRODUCT_W = SAMPLE_W + COEF_W + 1,
    parameter int unsigned BIAS = 0  // added to both sums
) (
    input  logic                        clk,
    input  hdp_iq_t                     sample,
    input  hdp_coef_t                   gain,
    output logic signed [PRODUCT_W-1:0] re,
    output logic signed [PRODUCT_W-1:0] im
);

  // The gain is split in two halves so that each stage holds a 16x9 multiply or one wide sum.
  localparam int unsigned LOW_W = COEF_W / 2;
  localparam int unsigned HIGH_W = COEF_W - LOW_W;
  localparam int unsigned HIGH_PART_W = SAMPLE_W + HIGH_W;
  localparam int unsigned LOW_PART_W = SAMPLE_W + LOW_W + 1;

  typedef struct packed {
    logic signed [HIGH_PART_W-1:0] high;
    logic signed [LOW_PART_W-1:0]  low;
  } part_t;

  function automatic part_t multiply(input logic signed [SAMPLE_W-1:0] value,
                                     input logic signed [COEF_W-1:0] factor);
    part_t part;
    part.high = value * $signed(factor[COEF_W-1:LOW_W]);
    part.low  = value * $signed({1'b0, factor[LOW_W-1:0]});
    return part;
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] join_part(input part_t part);
    return (PRODUCT_W'(part.high) <<< LOW_W) + PRODUCT_W'(part.low);
  endfunction

  // PARTIAL PRODUCTS
  part_t ii_q;
  part_t qq_q;
  part_t iq_q;
  part_t qi_q;

  always_ff @(posedge clk) begin
    ii_q <= multiply(sample.i, gain.i);
    qq_q <= multiply(sample.q, gain.q);
    iq_q <= multiply(sample.i, gain.q);
    qi_q <= multiply(sample.q, gain.i);
  end

  // SUMS
  always_ff @(posedge clk) begin
    re <= join_part(ii_q) - join_part(qq_q) + PRODUCT_W'(BIAS);
    im <= join_part(iq_q) + join_part(qi_q) + PRODUCT_W'(BIAS);
  end

endmodule
