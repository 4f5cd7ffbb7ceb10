// Four-tap fractional-delay filter with weights fixed for the whole buffer.
module hdp_align_farrow
  import hdp_pkg::*;
#(
    parameter int unsigned VALUE_W  = 18,
    parameter int unsigned WEIGHT_W = 18
) (
    input logic clk,

    input  logic    [          3:0][WEIGHT_W-1:0] weight,   // Q14, [0] on the newest sample
    input  hdp_iq_t                               in_data,
    output logic    [2*VALUE_W-1:0]               out_data  // {q, i}, Q15
);

  localparam int unsigned TAPS = FARROW_TAPS;
  localparam int unsigned WEIGHT_FRAC = 14;
  localparam int unsigned PRODUCT_W = SAMPLE_W + WEIGHT_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (WEIGHT_FRAC - 1);
  localparam logic signed [SUM_W-1:0] VALUE_MAX = (SUM_W'(1) <<< (VALUE_W - 1)) - 1'b1;
  localparam logic signed [SUM_W-1:0] VALUE_MIN = -(SUM_W'(1) <<< (VALUE_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;

  hdp_iq_t tap_q[TAPS];
  logic signed [PRODUCT_W-1:0] product_i_q[TAPS];
  logic signed [PRODUCT_W-1:0] product_q_q[TAPS];
  sum_t sum_i;
  sum_t sum_q;

  function automatic logic [VALUE_W-1:0] saturate(input sum_t value);
    if (value > VALUE_MAX) return VALUE_MAX[VALUE_W-1:0];
    if (value < VALUE_MIN) return VALUE_MIN[VALUE_W-1:0];
    return value[VALUE_W-1:0];
  endfunction

  // TAPS
  always_ff @(posedge clk) begin
    tap_q[0] <= in_data;
    for (int t = 1; t < TAPS; t++) tap_q[t] <= tap_q[t-1];
  end

  // PRODUCTS
  always_ff @(posedge clk) begin
    for (int t = 0; t < TAPS; t++) begin
      product_i_q[t] <= tap_q[t].i * $signed(weight[t]);
      product_q_q[t] <= tap_q[t].q * $signed(weight[t]);
    end
  end

  // SUM, ROUND AND SATURATE
  always_comb begin
    sum_i = HALF;
    sum_q = HALF;
    for (int t = 0; t < TAPS; t++) begin
      sum_i = sum_i + sum_t'(product_i_q[t]);
      sum_q = sum_q + sum_t'(product_q_q[t]);
    end
  end

  always_ff @(posedge clk) begin
    out_data <= {saturate(sum_q >>> WEIGHT_FRAC), saturate(sum_i >>> WEIGHT_FRAC)};
  end

endmodule
