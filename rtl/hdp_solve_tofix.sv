// Binary32 to 18-bit table gain, one = 2^15, rounded to nearest even and saturated.
module hdp_solve_tofix
  import hdp_pkg::*;
(
    input  logic                     clk,
    input  logic        [  FP_W-1:0] value,
    output logic signed [COEF_W-1:0] fixed
);

  localparam int unsigned MANT_W = 24;
  localparam int unsigned MAG_W = COEF_W;
  localparam logic [7:0] EXP_SATURATE = 8'd129;  // 4.0 and above
  localparam logic [7:0] EXP_SHIFT_BASE = 8'd135;  // exponent at which the mantissa is the gain
  localparam int unsigned SHIFT_ZERO = MANT_W + 1;

  logic sign;
  logic [7:0] field;
  logic [MANT_W-1:0] mant;
  logic [7:0] shift;
  /* verilator lint_off UNUSEDSIGNAL */  // the shift is at least 7, so the top bits stay zero
  logic [MANT_W-1:0] kept;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] lost;
  logic round_up;
  logic [MAG_W:0] magnitude;
  logic saturate;
  logic signed [COEF_W-1:0] result;

  always_comb begin
    sign = value[31];
    field = value[30:23];
    mant = {field != 8'd0, value[22:0]};
    shift = EXP_SHIFT_BASE - field;
    kept = '0;
    lost = '0;
    round_up = 1'b0;
    magnitude = '0;
    saturate = 1'b0;

    if (field == 8'hFF) begin
      saturate = value[22:0] == '0;
    end else if (field >= EXP_SATURATE) begin
      saturate = 1'b1;
    end else if (shift <= 8'(SHIFT_ZERO)) begin
      {kept, lost} = {mant, (MANT_W)'(0)} >> shift;
      round_up = lost[MANT_W-1] && ((|lost[MANT_W-2:0]) || kept[0]);
      magnitude = kept[MAG_W:0] + (MAG_W + 1)'(round_up);
    end

    // NaN gives zero
    if (saturate) result = sign ? {1'b1, (COEF_W - 1)'(0)} : {1'b0, {(COEF_W - 1) {1'b1}}};
    else if (!sign && magnitude >= (MAG_W + 1)'(1 << (COEF_W - 1)))
      result = {1'b0, {(COEF_W - 1) {1'b1}}};
    else if (sign && magnitude > (MAG_W + 1)'(1 << (COEF_W - 1))) result = {1'b1, (COEF_W - 1)'(0)};
    else if (sign) result = COEF_W'(-magnitude);
    else result = COEF_W'(magnitude);
  end

  always_ff @(posedge clk) begin
    fixed <= result;
  end

endmodule
