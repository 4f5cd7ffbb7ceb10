// Scaled 48-bit accumulator to binary32, round to nearest even.
module hdp_corr_float
  import hdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input logic signed [ACC_W-1:0] in_value,
    input logic        [      3:0] in_shift,  // value is in_value * 2^(in_shift - 30)

    output logic            out_valid,
    output logic [FP_W-1:0] out_value
);

  localparam int unsigned MANT_W = 24;
  localparam int unsigned LZ_W = $clog2(ACC_W);
  localparam int unsigned EXP_W = 8;
  // Biased exponent of bit ACC_W-1 with no shift: 127 + (ACC_W - 1) - 30.
  localparam int unsigned EXP_TOP = 127 + ACC_W - 1 - 30;

  logic valid_q[3];
  logic sign_q[3];
  logic zero_q[3];
  logic [ACC_W-1:0] magnitude_q;
  logic [3:0] shift_q[2];
  logic [ACC_W-1:0] normal_q;
  logic [LZ_W-1:0] lead_q;
  logic [EXP_W-1:0] exponent_q;
  logic [MANT_W:0] mantissa_q;  // with the carry of the rounding

  logic [LZ_W-1:0] lead;
  logic round_up;

  // MAGNITUDE
  always_ff @(posedge clk) begin
    sign_q[0]   <= in_value[ACC_W-1];
    zero_q[0]   <= (in_value == '0);
    magnitude_q <= in_value[ACC_W-1] ? -in_value : in_value;
    shift_q[0]  <= in_shift;
  end

  // NORMALISE
  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < ACC_W; bit_index++) begin
      if (magnitude_q[bit_index]) lead = LZ_W'(ACC_W - 1 - bit_index);
    end
  end

  always_ff @(posedge clk) begin
    sign_q[1] <= sign_q[0];
    zero_q[1] <= zero_q[0];
    normal_q <= magnitude_q << lead;
    lead_q <= lead;
    shift_q[1] <= shift_q[0];
  end

  // ROUND
  assign round_up = normal_q[ACC_W-MANT_W-1] &&
                    ((|normal_q[ACC_W-MANT_W-2:0]) || normal_q[ACC_W-MANT_W]);

  always_ff @(posedge clk) begin
    sign_q[2]  <= sign_q[1];
    zero_q[2]  <= zero_q[1];
    mantissa_q <= {1'b0, normal_q[ACC_W-1-:MANT_W]} + (MANT_W + 1)'(round_up);
    exponent_q <= EXP_W'(EXP_TOP) - EXP_W'(lead_q) + EXP_W'(shift_q[1]);
  end

  // PACK
  always_ff @(posedge clk) begin
    if (zero_q[2]) out_value <= '0;
    else if (mantissa_q[MANT_W]) out_value <= {sign_q[2], exponent_q + 1'b1, 23'd0};
    else out_value <= {sign_q[2], exponent_q, mantissa_q[MANT_W-2:0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 3; s++) valid_q[s] <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
      out_valid  <= valid_q[2];
    end
  end

endmodule
