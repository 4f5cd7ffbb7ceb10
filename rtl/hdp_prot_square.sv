// Power i*i + q*q of a valid sample, zero for a gap, registered twice.
module hdp_prot_square
  import hdp_pkg::*;
#(
    parameter bit WIDE_MODE = 1'b0,
    parameter int unsigned POWER_W = 32 + 32'(WIDE_MODE)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  hdp_iq_t                  sample,
    input  logic                     valid,
    input  logic                     wide,               // add the partner's squares
    input  logic    [2*SAMPLE_W-1:0] partner_square[2],
    output logic    [2*SAMPLE_W-1:0] square        [2],  // I^2 and Q^2, registered once
    output logic    [   POWER_W-1:0] power               // of the sample two cycles earlier
);

  logic signed [2*SAMPLE_W-1:0] square_i_q;
  logic signed [2*SAMPLE_W-1:0] square_q_q;
  logic valid_q;

  always_ff @(posedge clk) begin
    square_i_q <= sample.i * sample.i;
    square_q_q <= sample.q * sample.q;
  end

  assign square[0] = square_i_q;
  assign square[1] = square_q_q;

  // SUM
  // In wide mode the even lane adds the odd lane's squares of the same beat, four operands in one
  // stage, so both powers of a beat reach the limiter as one.
  logic [POWER_W-1:0] sum;

  if (WIDE_MODE) begin : g_wide
    assign sum = POWER_W'(square_i_q) + POWER_W'(square_q_q) +
        (wide ? POWER_W'(partner_square[0]) + POWER_W'(partner_square[1]) : '0);
  end else begin : g_narrow
    assign sum = POWER_W'(square_i_q + square_q_q);

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_partner;  // no partner lane in this build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_partner = ^{wide, partner_square[0], partner_square[1]};
  end

  // Gaps and the pipeline fill after reset must not reach the sums.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      power   <= '0;
    end else begin
      valid_q <= valid;
      power   <= valid_q ? sum : '0;
    end
  end

endmodule
