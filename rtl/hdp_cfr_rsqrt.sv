// Excess gain 1 - T/|x| of the CFR by seed ROM and one Newton step, from a normalized envelope.
module hdp_cfr_rsqrt
  import hdp_pkg::*;
(
    input  logic                clk,
    input  logic [         3:0] shift,      // normalizing shift in bit pairs
    input  logic [         7:0] index,      // seed ROM index
    input  logic [        17:0] mant,       // normalized envelope
    input  logic [SAMPLE_W-2:0] threshold,  // T below full scale
    output logic [SAMPLE_W-1:0] gain        // K, one = 2^15, four cycles after the inputs
);

  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned SEED_W = 18;
  localparam int unsigned THRESHOLD_W = SAMPLE_W - 1;
  localparam int unsigned FIRST_W = THRESHOLD_W + SEED_W;
  localparam int unsigned SECOND_W = MANT_W + SEED_W;
  localparam int unsigned NEWTON_W = SECOND_W;
  localparam int unsigned SHIFTED_W = NEWTON_W + (1 << SHIFT_W) - 1;
  localparam int unsigned RATIO_LSB = 20;
  localparam int unsigned RATIO_W = SAMPLE_W - 1;
  localparam logic [SAMPLE_W-1:0] GAIN_ONE = SAMPLE_W'(1) << RATIO_W;

  logic [SEED_W-1:0] seed_a;
  logic [SEED_W-1:0] seed_b;
  logic [SHIFT_W-1:0] shift_r;
  logic [SEED_W-1:0] seed_a_r;
  logic [SEED_W-1:0] seed_b_r;
  logic [MANT_W-1:0] mant_threshold_r;
  logic [THRESHOLD_W-1:0] threshold_r;
  logic [SHIFT_W-1:0] shift_p;
  logic [FIRST_W-1:0] first_p;
  logic [SECOND_W-1:0] second_p;
  logic [SHIFT_W-1:0] shift_s;
  logic [NEWTON_W-1:0] newton_s;
  logic [SHIFTED_W-1:0] shifted;
  logic [RATIO_W:0] ratio;

  // SEED AND m*T
  hdp_cfr_rsqrt_rom u_rom (
      .index (index),
      .seed_a(seed_a),
      .seed_b(seed_b)
  );

  always_ff @(posedge clk) begin
    shift_r <= shift;
    seed_a_r <= seed_a;
    seed_b_r <= seed_b;
    threshold_r <= threshold;
    mant_threshold_r <= MANT_W'((MANT_W + THRESHOLD_W)'(mant) * (MANT_W + THRESHOLD_W)'(threshold)
                                >> THRESHOLD_W);
  end

  // NEWTON PRODUCTS
  always_ff @(posedge clk) begin
    shift_p  <= shift_r;
    first_p  <= FIRST_W'(threshold_r) * FIRST_W'(seed_a_r);
    second_p <= SECOND_W'(mant_threshold_r) * SECOND_W'(seed_b_r);
  end

  always_ff @(posedge clk) begin
    shift_s  <= shift_p;
    newton_s <= (NEWTON_W'(first_p) << 3) - second_p;
  end

  // RATIO AND GAIN
  always_comb begin
    shifted = SHIFTED_W'(newton_s) << shift_s;
    if (shifted[SHIFTED_W-1:RATIO_LSB+RATIO_W] != '0) ratio = (RATIO_W + 1)'(1) << RATIO_W;
    else ratio = (RATIO_W + 1)'(shifted >> RATIO_LSB);
  end

  always_ff @(posedge clk) begin
    gain <= GAIN_ONE - SAMPLE_W'(ratio);
  end

endmodule
