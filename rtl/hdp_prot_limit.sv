// Sliding-window power limit over 16 blocks of 2^b samples.
module hdp_prot_limit
  import hdp_pkg::*;
#(
    parameter bit WIDE_MODE = 1'b0,
    parameter int unsigned POWER_W = 32 + 32'(WIDE_MODE)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               restart,     // empty the window
    input  logic               enable,
    input  logic               wide,        // one power per beat of two samples
    input  logic [        3:0] block_log2,  // b
    input  logic [       31:0] threshold,   // mean power per sample over the window
    input  logic [POWER_W-1:0] power,       // i*i + q*q of one sample, or of both samples of a beat
    output logic               over         // pulse, the window sum exceeded the limit
);

  localparam int unsigned BLOCKS = 16;
  localparam int unsigned BLOCK_PTR_W = 4;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned BLOCK_W = 32 + 15;  // a wide block is at most half as many beats
  localparam int unsigned WINDOW_W = BLOCK_W + BLOCK_PTR_W;

  // BLOCK SUMS
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] last;
  logic [BLOCK_W-1:0] block_q;
  logic [BLOCK_W-1:0] finished_q;
  logic finished_valid_q;
  logic [3:0] block_shift;  // b in narrow mode, max(b, 1) - 1 in wide mode
  logic [4:0] limit_shift;

  // BLOCK LENGTH
  // A wide block of 2^b samples is 2^(b-1) beats, and b = 0 acts as b = 1.
  if (WIDE_MODE) begin : g_wide
    logic [3:0] wide_log2;

    assign wide_log2   = block_log2 == '0 ? 4'd1 : block_log2;
    assign block_shift = wide ? wide_log2 - 1'b1 : block_log2;
    assign limit_shift = 5'(wide ? wide_log2 : block_log2) + 5'(BLOCK_PTR_W);
  end else begin : g_narrow
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wide;  // narrow build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_wide = wide;

    assign block_shift = block_log2;
    assign limit_shift = 5'(block_log2) + 5'(BLOCK_PTR_W);
  end

  assign last = (COUNT_W'(1) << block_shift) - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      count_q <= '0;
      block_q <= '0;
      finished_valid_q <= 1'b0;
    end else if (count_q >= last) begin
      count_q <= '0;
      block_q <= '0;
      finished_valid_q <= 1'b1;
    end else begin
      count_q <= count_q + 1'b1;
      block_q <= block_q + BLOCK_W'(power);
      finished_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (count_q >= last) finished_q <= block_q + BLOCK_W'(power);
  end

  // RING OF THE LAST 16 BLOCKS
  logic [BLOCK_W-1:0] ring[BLOCKS];
  logic [BLOCK_PTR_W-1:0] pointer_q;
  logic full_q;
  logic signed [BLOCK_W:0] delta_q;
  logic delta_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      pointer_q <= '0;
      full_q <= 1'b0;
      delta_valid_q <= 1'b0;
    end else begin
      delta_valid_q <= finished_valid_q;
      if (finished_valid_q) begin
        pointer_q <= pointer_q + 1'b1;
        if (pointer_q == BLOCK_PTR_W'(BLOCKS - 1)) full_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finished_valid_q) begin
      ring[pointer_q] <= finished_q;
      delta_q <= $signed({1'b0, finished_q}) - (full_q ? $signed({1'b0, ring[pointer_q]}) : '0);
    end
  end

  // WINDOW SUM AND COMPARE
  // The window is summed in two halves, the low half and its carry one cycle ahead of the high
  // half, so that no carry chain spans the whole window. The low half is held for a cycle to
  // compare one consistent sum, because a block can end in every cycle.
  localparam int unsigned LOW_W = WINDOW_W / 2;
  localparam int unsigned HIGH_W = WINDOW_W - LOW_W;

  logic [WINDOW_W-1:0] delta_window;
  logic [LOW_W-1:0] low_q;
  logic carry_q;
  logic [HIGH_W-1:0] delta_high_q;
  logic high_valid_q;
  logic [HIGH_W-1:0] high_q;
  logic [LOW_W-1:0] low_held_q;
  logic [WINDOW_W-1:0] window_q;
  logic compare_q;
  logic [WINDOW_W-1:0] limit_q;

  assign delta_window = WINDOW_W'(delta_q);
  assign window_q = {high_q, low_held_q};

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      low_q <= '0;
      carry_q <= 1'b0;
      high_valid_q <= 1'b0;
      high_q <= '0;
      low_held_q <= '0;
      compare_q <= 1'b0;
      over <= 1'b0;
    end else begin
      if (delta_valid_q) {carry_q, low_q} <= {1'b0, low_q} + {1'b0, delta_window[LOW_W-1:0]};
      high_valid_q <= delta_valid_q;
      if (high_valid_q) begin
        high_q <= high_q + delta_high_q + HIGH_W'(carry_q);
        low_held_q <= low_q;
      end
      compare_q <= high_valid_q;
      over <= compare_q && enable && window_q > limit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (delta_valid_q) delta_high_q <= delta_window[WINDOW_W-1:LOW_W];
  end

  always_ff @(posedge clk) begin
    limit_q <= WINDOW_W'(threshold) << limit_shift;
  end

endmodule
