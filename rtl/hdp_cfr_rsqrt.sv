// Excess gain 1 - T/|x| of one CFR stage by seed ROM and one Newton step.
module hdp_cfr_rsqrt
  import hdp_pkg::*;
(
    input  logic                  clk,
    input  logic [2*SAMPLE_W-1:0] power,      // p, valid two cycles after the sample
    input  logic [  SAMPLE_W-2:0] threshold,  // T below full scale
    output logic [  SAMPLE_W-1:0] gain        // K, one = 2^15, five cycles after power
);

  localparam int unsigned POWER_W = 2 * SAMPLE_W;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned INDEX_W = 8;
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

  logic [SHIFT_W-1:0] shift_comb;
  logic [POWER_W-1:0] normalized;
  logic [SHIFT_W-1:0] shift_n;
  logic [INDEX_W-1:0] index_n;
  logic [MANT_W-1:0] mant_n;
  logic [SEED_W-1:0] seed_a;
  logic [SEED_W-1:0] seed_b;
  logic [SHIFT_W-1:0] shift_r;
  logic [SEED_W-1:0] seed_a_r;
  logic [SEED_W-1:0] seed_b_r;
  logic [MANT_W-1:0] mant_threshold_r;
  logic [SHIFT_W-1:0] shift_p;
  logic [FIRST_W-1:0] first_p;
  logic [SECOND_W-1:0] second_p;
  logic [SHIFT_W-1:0] shift_s;
  logic [NEWTON_W-1:0] newton_s;
  logic [SHIFTED_W-1:0] shifted;
  logic [RATIO_W:0] ratio;

  // NORMALIZE
  // Shift by whole bit pairs so that the square root halves the shift exactly.
  always_comb begin
    shift_comb = SHIFT_W'((1 << SHIFT_W) - 1);
    for (int pair = 0; pair < POWER_W / 2; pair++) begin
      if (power[2*pair+:2] != 2'b00) shift_comb = SHIFT_W'((POWER_W / 2) - 1 - pair);
    end
    normalized = power << (2 * shift_comb);
  end

  always_ff @(posedge clk) begin
    shift_n <= shift_comb;
    index_n <= INDEX_W'(normalized >> (POWER_W - INDEX_W));
    mant_n  <= MANT_W'(normalized >> (POWER_W - MANT_W));
  end

  // SEED AND m*T
  hdp_cfr_rsqrt_rom u_rom (
      .index (index_n),
      .seed_a(seed_a),
      .seed_b(seed_b)
  );

  always_ff @(posedge clk) begin
    shift_r <= shift_n;
    seed_a_r <= seed_a;
    seed_b_r <= seed_b;
    mant_threshold_r <= MANT_W'((MANT_W + THRESHOLD_W)'(mant_n) * (MANT_W + THRESHOLD_W)'(threshold)
                                >> THRESHOLD_W);
  end

  // NEWTON PRODUCTS
  always_ff @(posedge clk) begin
    shift_p  <= shift_r;
    first_p  <= FIRST_W'(threshold) * FIRST_W'(seed_a_r);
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
