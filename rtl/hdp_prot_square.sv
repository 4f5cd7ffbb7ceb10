// Power i*i + q*q of a valid sample, zero for a gap, registered twice.
module hdp_prot_square
  import hdp_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  hdp_iq_t        sample,
    input  logic           valid,
    output logic    [31:0] power    // of the sample two cycles earlier
);

  logic signed [2*SAMPLE_W-1:0] square_i_q;
  logic signed [2*SAMPLE_W-1:0] square_q_q;
  logic valid_q;

  always_ff @(posedge clk) begin
    square_i_q <= sample.i * sample.i;
    square_q_q <= sample.q * sample.q;
  end

  // Gaps and the pipeline fill after reset must not reach the sums.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      power   <= '0;
    end else begin
      valid_q <= valid;
      power   <= valid_q ? 32'(square_i_q + square_q_q) : '0;
    end
  end

endmodule
