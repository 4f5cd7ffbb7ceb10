// Mean power of a sample stream over windows of 2^(p+8) samples, latched at each window end.
module hdp_prot_meter
  import hdp_pkg::*;
#(
    parameter bit WIDE_MODE = 1'b0,
    parameter int unsigned POWER_W = 32 + 32'(WIDE_MODE)
) (
    input logic clk,
    input logic rst_n,
    input logic wide,  // one power per beat of two samples
    input logic [3:0] window_log2,  // p
    input logic [POWER_W-1:0] power,  // i*i + q*q of one sample, or of both samples of a beat
    output logic [31:0] mean
);

  localparam int unsigned WINDOW_OFFSET = 8;
  localparam int unsigned COUNT_W = 16 + WINDOW_OFFSET;
  localparam int unsigned SUM_W = 32 + 15 + WINDOW_OFFSET;

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] last;
  logic [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] total_q;
  logic done_q;

  // A wide window of 2^(p+8) samples is 2^(p+7) beats.
  if (WIDE_MODE) begin : g_wide
    assign last = (COUNT_W'(1) << (32'(window_log2) + WINDOW_OFFSET - 32'(wide))) - 1'b1;
  end else begin : g_narrow
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wide;  // narrow build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_wide = wide;

    assign last = (COUNT_W'(1) << (32'(window_log2) + WINDOW_OFFSET)) - 1'b1;
  end

  // ACCUMULATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      sum_q   <= '0;
      done_q  <= 1'b0;
    end else if (count_q >= last) begin
      count_q <= '0;
      sum_q   <= '0;
      done_q  <= 1'b1;
    end else begin
      count_q <= count_q + 1'b1;
      sum_q   <= sum_q + SUM_W'(power);
      done_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (count_q >= last) total_q <= sum_q + SUM_W'(power);
  end

  // LATCH
  always_ff @(posedge clk) begin
    if (!rst_n) mean <= '0;
    else if (done_q) mean <= 32'(total_q >> (32'(window_log2) + WINDOW_OFFSET));
  end

endmodule
