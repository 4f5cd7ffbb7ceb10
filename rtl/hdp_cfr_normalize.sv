// Normalization of the CFR envelope for the reciprocal square root.
module hdp_cfr_normalize
  import hdp_pkg::*;
(
    input  logic [2*SAMPLE_W-1:0] power,  // p
    output logic [           3:0] shift,  // s, in bit pairs
    output logic [           7:0] index,  // j = pn >> 24
    output logic [          17:0] mant    // m = pn >> 14
);

  localparam int unsigned POWER_W = 2 * SAMPLE_W;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned MANT_W = 18;

  logic [POWER_W-1:0] normalized;

  // Shift by whole bit pairs so that the square root halves the shift exactly.
  always_comb begin
    shift = SHIFT_W'((1 << SHIFT_W) - 1);
    for (int pair = 0; pair < POWER_W / 2; pair++) begin
      if (power[2*pair+:2] != 2'b00) shift = SHIFT_W'((POWER_W / 2) - 1 - pair);
    end
    normalized = power << (2 * shift);
    index = INDEX_W'(normalized >> (POWER_W - INDEX_W));
    mant = MANT_W'(normalized >> (POWER_W - MANT_W));
  end

endmodule
