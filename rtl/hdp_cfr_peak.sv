// Windowed local-maximum peak detector of one CFR stage.
module hdp_cfr_peak
  import hdp_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  hdp_iq_t                  sample,        // stage input
    input  logic                     sample_valid,  // low for a gap, which counts as zero
    input  logic                     enable,
    input  logic    [2*SAMPLE_W-1:0] threshold_sq,
    input  logic    [ CFR_WIN_W-1:0] window,        // 1 to CFR_WIN_MAX
    output logic    [2*SAMPLE_W-1:0] power,         // p of the sample two cycles back
    output logic                     peak           // decision for the sample ten cycles back
);

  localparam int unsigned POWER_W = 2 * SAMPLE_W;
  localparam int unsigned SQUARE_W = POWER_W - 1;
  localparam int unsigned DIFF_W = POWER_W + 2;

  logic [SQUARE_W-1:0] square_i;
  logic [SQUARE_W-1:0] square_q;
  logic [POWER_W-1:0] power_line[CFR_WIN_MAX];
  logic [CFR_WIN_MAX:1] not_below;  // p(n-k) >= p(n) for the newest sample n
  logic candidate;
  logic earlier_ok;
  logic [CFR_WIN_MAX-1:0] partial;  // partial[k]: sample n-1-k still a peak

  // SQUARES
  // A gap clears the squares at the register rather than zeroing the multiplier
  // inputs, which keeps the valid fan-out off the multiply path.
  always_ff @(posedge clk) begin
    if (!rst_n || !sample_valid) begin
      square_i <= '0;
      square_q <= '0;
    end else begin
      square_i <= SQUARE_W'(sample.i * sample.i);
      square_q <= SQUARE_W'(sample.q * sample.q);
    end
  end

  // ENVELOPE LINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CFR_WIN_MAX; k++) begin
        power_line[k] <= '0;
      end
    end else begin
      power_line[0] <= POWER_W'(square_i) + POWER_W'(square_q);
      for (int k = 1; k < CFR_WIN_MAX; k++) begin
        power_line[k] <= power_line[k-1];
      end
    end
  end

  assign power = power_line[0];

  // COMPARISONS AGAINST THE NEWEST SAMPLE
  // Both sides of every test come from one three-operand difference so that the
  // envelope add and the compare share a single carry chain.
  always_comb begin
    logic [DIFF_W-1:0] diff;
    for (int k = 1; k <= CFR_WIN_MAX; k++) begin
      diff = DIFF_W'(power_line[k-1]) - DIFF_W'(square_i) - DIFF_W'(square_q);
      not_below[k] = !diff[DIFF_W-1];
    end
    diff = DIFF_W'(threshold_sq) - DIFF_W'(square_i) - DIFF_W'(square_q);
    candidate = enable && diff[DIFF_W-1];
    earlier_ok = 1'b1;
    for (int k = 1; k <= CFR_WIN_MAX; k++) begin
      if (k <= int'(window) && not_below[k]) earlier_ok = 1'b0;
    end
  end

  // DECISION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial <= '0;
      peak <= 1'b0;
    end else begin
      partial[0] <= candidate && earlier_ok;
      for (int k = 1; k < CFR_WIN_MAX; k++) begin
        partial[k] <= partial[k-1] && (not_below[k] || k > int'(window));
      end
      peak <= partial[CFR_WIN_MAX-1] && (not_below[CFR_WIN_MAX] || CFR_WIN_MAX > int'(window));
    end
  end

endmodule
