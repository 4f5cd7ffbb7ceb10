// Windowed local-maximum peak detector of one CFR stage.
module hdp_cfr_peak
  import hdp_pkg::*;
#(
    parameter int unsigned WIDE_MODE = 0,
    parameter int unsigned LANE = 0,
    parameter int unsigned LINK_DEPTH = CFR_WIN_MAX / 2 + 1
) (
    input logic clk,
    input logic rst_n,
    input logic wide,  // pair joined, this lane holds every other sample
    input hdp_iq_t sample,  // stage input
    input logic sample_valid,  // low for a gap, which counts as zero
    input logic enable,
    input logic [2*SAMPLE_W-1:0] threshold_sq,
    input logic [CFR_WIN_W-1:0] window,  // 1 to CFR_WIN_MAX
    output logic [2*SAMPLE_W-1:0] power,  // p of the sample two cycles back
    input logic [LINK_DEPTH-1:0][2*SAMPLE_W-1:0] partner_power,  // partner envelopes, newest first
    input logic [CFR_WIN_MAX:1] partner_below,
    output logic [LINK_DEPTH-1:0][2*SAMPLE_W-1:0] own_power,
    output logic [CFR_WIN_MAX:1] own_below,  // comparisons of the newest wide sample
    output logic peak  // decision for the sample ten cycles back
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
  logic narrow_peak;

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

  for (genvar k = 0; k < LINK_DEPTH; k++) begin : g_own_power
    assign own_power[k] = power_line[k];
  end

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
      narrow_peak <= 1'b0;
    end else begin
      partial[0] <= candidate && earlier_ok;
      for (int k = 1; k < CFR_WIN_MAX; k++) begin
        partial[k] <= partial[k-1] && (not_below[k] || k > int'(window));
      end
      narrow_peak <= partial[CFR_WIN_MAX-1] && (not_below[CFR_WIN_MAX] || CFR_WIN_MAX > int'(window));
    end
  end

  // WIDE DECISION
  // Sample n = 2t + LANE is tested in cycle 2 against the eight samples before it. The tests
  // against the own lane at even distances and the threshold test are the narrow ones of cycle
  // 1, registered, and only the odd distances need comparators on the partner's envelopes.
  // Each lane registers the tests of its newest sample for the partner. The forward tests of a
  // sample then come in over the next five beats, two per beat, and the decision waits two
  // cycles more to keep the narrow cycle of the excess path.
  if (WIDE_MODE != 0) begin : g_wide
    localparam int unsigned WIDE_STEPS = CFR_WIN_MAX / 2 + 1;

    logic [CFR_WIN_MAX/2:1] own_tests;  // narrow tests of the newest sample, a cycle later
    logic candidate_r;
    logic [CFR_WIN_MAX:1] below;
    logic [CFR_WIN_MAX:1] below_r;
    logic [CFR_WIN_MAX:1] even_below;
    logic [CFR_WIN_MAX:1] odd_below;
    logic candidate_wide;
    logic earlier_wide;
    logic [WIDE_STEPS:0] chain;
    logic decided;
    logic wide_peak;

    function automatic logic forward_ok(input int offset, input logic [CFR_WIN_MAX:1] tests,
                                        input logic [CFR_WIN_W-1:0] half_window);
      if (offset < 1 || offset > CFR_WIN_MAX || offset > int'(half_window)) return 1'b1;
      return tests[offset];
    endfunction

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        own_tests   <= '0;
        candidate_r <= 1'b0;
      end else begin
        own_tests   <= not_below[CFR_WIN_MAX/2:1];
        candidate_r <= candidate;
      end
    end

    always_comb begin
      for (int k = 1; k <= CFR_WIN_MAX; k++) begin
        if (k % 2 == 0) below[k] = own_tests[k/2];
        else if (LANE == 0) below[k] = partner_power[(k+1)/2] >= power_line[0];
        else below[k] = partner_power[(k-1)/2] >= power_line[0];
      end
      candidate_wide = candidate_r;
      earlier_wide   = 1'b1;
      for (int k = 1; k <= CFR_WIN_MAX; k++) begin
        if (k <= int'(window) && below[k]) earlier_wide = 1'b0;
      end
    end

    assign even_below = (LANE == 0) ? below_r : partner_below;
    assign odd_below  = (LANE == 0) ? partner_below : below_r;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        below_r <= '0;
        chain <= '0;
        decided <= 1'b0;
        wide_peak <= 1'b0;
      end else begin
        below_r  <= below;
        chain[0] <= candidate_wide && earlier_wide;
        for (int j = 0; j < WIDE_STEPS; j++) begin
          chain[j+1] <= chain[j] && forward_ok(2 * j - int'(LANE), even_below, window) &&
              forward_ok(2 * j + 1 - int'(LANE), odd_below, window);
        end
        decided   <= chain[WIDE_STEPS];
        wide_peak <= decided;
      end
    end

    assign own_below = below_r;
    assign peak = wide ? wide_peak : narrow_peak;
  end else begin : g_narrow
    logic unused_partner;

    assign unused_partner = ^{wide, partner_power, partner_below};
    assign own_below = '0;
    assign peak = narrow_peak;
  end

endmodule
