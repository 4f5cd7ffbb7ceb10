// Drops COEF_FRAC fraction bits of a product sum and saturates it to a sample.
module hdp_lut_saturate
  import hdp_pkg::*;
#(
    parameter int unsigned IN_W = SAMPLE_W + COEF_W + 1
) (
    input  logic signed [    IN_W-1:0] value,   // rounding constant already added
    output logic signed [SAMPLE_W-1:0] result,
    output logic                       clipped
);

  localparam int unsigned KEEP_W = IN_W - COEF_FRAC;
  localparam logic signed [KEEP_W-1:0] LIMIT_HIGH = (1 <<< (SAMPLE_W - 1)) - 1;
  localparam logic signed [KEEP_W-1:0] LIMIT_LOW = -(1 <<< (SAMPLE_W - 1));

  logic signed [KEEP_W-1:0] kept;

  assign kept = value[IN_W-1:COEF_FRAC];

  always_comb begin
    if (kept > LIMIT_HIGH) begin
      result  = SAMPLE_W'(LIMIT_HIGH);
      clipped = 1'b1;
    end else if (kept < LIMIT_LOW) begin
      result  = SAMPLE_W'(LIMIT_LOW);
      clipped = 1'b1;
    end else begin
      result  = SAMPLE_W'(kept);
      clipped = 1'b0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [COEF_FRAC-1:0] unused_fraction;  // truncated by design, rounding is in the sum
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fraction = value[COEF_FRAC-1:0];

endmodule
