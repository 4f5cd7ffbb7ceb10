// Restoring divider, one quotient bit per cycle, quotient saturated to QUOTIENT_W bits.
module hdp_align_div #(
    parameter int unsigned NUM_W = 72,
    parameter int unsigned DEN_W = 64,
    parameter int unsigned QUOTIENT_W = 17
) (
    input logic clk,
    input logic rst_n,

    input  logic                  start,
    input  logic [     NUM_W-1:0] numerator,
    input  logic [     DEN_W-1:0] denominator,  // non-zero
    output logic                  done,         // pulse
    output logic [QUOTIENT_W-1:0] quotient      // min(floor(num / den), 2^QUOTIENT_W - 1)
);

  localparam int unsigned WIDE_W = DEN_W + QUOTIENT_W + 1;
  localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1);

  logic busy_q;
  logic [STEP_W-1:0] step_q;
  logic [NUM_W-1:0] remainder_q;
  logic [WIDE_W-1:0] divisor_q;
  logic [WIDE_W-1:0] trial;
  logic overflow;

  assign overflow = (numerator >> QUOTIENT_W) >= NUM_W'(denominator);
  assign trial = divisor_q << (step_q - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start && overflow) begin
        done <= 1'b1;
      end else if (start) begin
        busy_q <= 1'b1;
      end else if (busy_q && step_q == STEP_W'(1)) begin
        busy_q <= 1'b0;
        done   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder_q <= numerator;
      divisor_q <= WIDE_W'(denominator);
      step_q <= STEP_W'(QUOTIENT_W);
      quotient <= overflow ? '1 : '0;
    end else if (busy_q) begin
      step_q <= step_q - 1'b1;
      if (WIDE_W'(remainder_q) >= trial) begin
        remainder_q <= remainder_q - NUM_W'(trial);
        quotient[step_q-1'b1] <= 1'b1;
      end
    end
  end

endmodule
