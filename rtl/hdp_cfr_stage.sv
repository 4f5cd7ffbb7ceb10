// One peak-cancellation stage of the crest-factor reduction.
module hdp_cfr_stage
  import hdp_pkg::*;
#(
    parameter int unsigned LINE_DELAY = 36,
    parameter int unsigned TERM_W = 19,
    parameter int unsigned WIDE_MODE = 0,
    parameter int unsigned LANE = 0,
    parameter int unsigned LINK_DEPTH = CFR_WIN_MAX / 2 + 1
) (
    input logic clk,
    input logic rst_n,
    input logic wide,
    input logic [SAMPLE_W-1:0] threshold,  // amplitude, 2^15 and above disables
    input logic [CFR_WIN_W-1:0] window,
    input logic pulse_write,
    input logic [CFR_TAP_W-1:0] pulse_tap,
    input hdp_iq_t pulse_data,
    input hdp_iq_t in_data,
    input hdp_side_t in_side,
    output hdp_iq_t line_in,  // main path into the shared delay line
    input hdp_iq_t line_out,  // line_in of LINE_DELAY cycles before
    output logic [2*SAMPLE_W-1:0] power,  // to the shared excess, cycle 2
    output logic [SAMPLE_W-2:0] threshold_r,
    output hdp_iq_t x_early,  // cycle 6
    output hdp_iq_t x_late,  // cycle 7
    output hdp_iq_t tap0,
    input hdp_iq_t excess,  // from the shared excess, cycle 9
    input logic signed [TERM_W-1:0] tap0_term_i,  // cycle 11
    input logic signed [TERM_W-1:0] tap0_term_q,
    output hdp_iq_t out_data,
    output hdp_side_t out_side,
    output logic skipped,  // a peak found no free generator
    input logic [LINK_DEPTH-1:0][2*SAMPLE_W-1:0] partner_power,
    input logic [CFR_WIN_MAX:1] partner_below,
    input logic partner_peak,
    input logic partner_aligned,
    output logic [LINK_DEPTH-1:0][2*SAMPLE_W-1:0] own_power,
    output logic [CFR_WIN_MAX:1] own_below,
    output logic own_peak,
    output logic own_aligned
);

  localparam int unsigned POWER_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = SAMPLE_W + 6;
  localparam int unsigned LATE_AT = 7;  // last cycle of the main path kept in flops
  localparam int unsigned SUM_AT = LAT_CFR_STAGE - 1;
  localparam int unsigned WIDE_SUM_AT = LAT_CFR_STAGE_WIDE - 1;
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX = SUM_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN = -SUM_W'(1 << (SAMPLE_W - 1));

  logic enable;
  logic [POWER_W-1:0] threshold_sq;
  logic [CFR_WIN_W-1:0] window_r;
  hdp_iq_t clean;
  hdp_iq_t x_line[1:LATE_AT];
  hdp_side_t side_line[1:LAT_CFR_STAGE];
  logic peak;  // decision for the sample at cycle 10
  logic peak_aligned;  // the same decision at cycle 11, when its excess terms are ready
  hdp_iq_t excess_line[1:2];  // excess at cycles 10 and 11
  hdp_iq_t tap1;
  hdp_iq_t tap2;
  logic [CFR_GENERATORS-1:0] busy;
  logic [CFR_GENERATORS-1:0] busy_next;
  logic [CFR_GENERATORS-1:0] busy_odd;  // taken for a peak at an odd sample
  logic [CFR_GENERATORS-1:0] busy_next_odd;
  logic [CFR_GENERATORS-1:0] read_busy;
  logic [CFR_GENERATORS-1:0] read_odd;
  logic [CFR_GENERATORS-1:0] free;
  logic any_peak;  // a peak of either lane at cycle 11
  logic next_odd;  // the peak of cycle 10 is at an odd sample
  logic start_odd;
  logic sum_valid;
  logic [CFR_GENERATORS-1:0] start;
  logic [CFR_GENERATORS-1:0][CFR_TAP_W-1:0] read_tap;
  hdp_iq_t [CFR_GENERATORS-1:0] read_data;
  logic signed [TERM_W-1:0] term_i[CFR_GENERATORS];
  logic signed [TERM_W-1:0] term_q[CFR_GENERATORS];

  if (LINE_DELAY != SUM_AT - LATE_AT) begin : g_line_check
    $error("hdp_cfr_stage: LINE_DELAY must be %0d", SUM_AT - LATE_AT);
  end

  // SETTINGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable   <= 1'b0;
      window_r <= CFR_WIN_W'(1);
    end else begin
      enable <= !threshold[SAMPLE_W-1];
      if (window == '0) window_r <= CFR_WIN_W'(1);
      else if (int'(window) > CFR_WIN_MAX) window_r <= CFR_WIN_W'(CFR_WIN_MAX);
      else window_r <= window;
    end
  end

  always_ff @(posedge clk) begin
    threshold_r  <= threshold[SAMPLE_W-2:0];
    threshold_sq <= POWER_W'(threshold[SAMPLE_W-2:0]) * POWER_W'(threshold[SAMPLE_W-2:0]);
  end

  // DELAY LINES
  // Only the part up to the excess product is kept here. The rest of the main path runs
  // through the register file that both stages share.
  assign clean = in_side.valid ? in_data : '0;

  always_ff @(posedge clk) begin
    x_line[1] <= clean;
    for (int k = 2; k <= LATE_AT; k++) begin
      x_line[k] <= x_line[k-1];
    end
  end

  assign x_early = x_line[LATE_AT-1];
  assign x_late  = x_line[LATE_AT];
  assign line_in = x_line[LATE_AT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= LAT_CFR_STAGE; k++) begin
        side_line[k] <= '0;
      end
    end else begin
      side_line[1] <= in_side;
      for (int k = 2; k <= LAT_CFR_STAGE; k++) begin
        side_line[k] <= side_line[k-1];
      end
    end
  end

  // DETECTION
  hdp_cfr_peak #(
      .WIDE_MODE (WIDE_MODE),
      .LANE      (LANE),
      .LINK_DEPTH(LINK_DEPTH)
  ) u_peak (
      .clk          (clk),
      .rst_n        (rst_n),
      .wide         (wide),
      .sample       (in_data),
      .sample_valid (in_side.valid),
      .enable       (enable),
      .threshold_sq (threshold_sq),
      .window       (window_r),
      .power        (power),
      .partner_power(partner_power),
      .partner_below(partner_below),
      .own_power    (own_power),
      .own_below    (own_below),
      .peak         (peak)
  );

  assign own_peak = peak;
  assign own_aligned = peak_aligned;

  // EXCESS
  // The shared excess path answers one cycle later than a stage of its own would, so the
  // decision and the excess wait one cycle here and the output sum takes one cycle less.
  always_ff @(posedge clk) begin
    if (!rst_n) peak_aligned <= 1'b0;
    else peak_aligned <= peak;
  end

  always_ff @(posedge clk) begin
    excess_line[1] <= excess;
    excess_line[2] <= excess_line[1];
  end

  // PULSE STORE
  hdp_cfr_pulse_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .wide      (wide),
      .write_en  (pulse_write),
      .write_tap (pulse_tap),
      .write_data(pulse_data),
      .read_busy (read_busy),
      .read_odd  (read_odd),
      .read_tap  (read_tap),
      .read_data (read_data),
      .tap0      (tap0),
      .tap1      (tap1),
      .tap2      (tap2)
  );

  // ALLOCATION
  // In wide mode both lanes run the same allocation from both lanes' decisions, so generator g
  // of each lane starts in the same cycle. Whether a generator is free depends on the parity of
  // the new peak, because the busy span is counted in samples.
  if (WIDE_MODE != 0) begin : g_wide_peaks
    assign any_peak  = peak_aligned || (wide && partner_aligned);
    assign next_odd  = (LANE == 0) ? partner_peak : peak;
    assign start_odd = (LANE == 0) ? partner_aligned : peak_aligned;
  end else begin : g_narrow_peaks
    logic unused_partner;

    assign unused_partner = partner_peak ^ partner_aligned;
    assign any_peak = peak_aligned;
    assign next_odd = 1'b0;
    assign start_odd = 1'b0;
  end

  assign free = (wide && start_odd) ? ~busy_odd : ~busy;

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int g = 0; g < CFR_GENERATORS; g++) begin
      start[g] = any_peak && free[g] && !taken;
      if (free[g]) taken = 1'b1;
    end
  end

  // The skip is decided from the decision before its alignment and the generators one cycle
  // ahead, which keeps the skipped count on the cycle that the unit note gives.
  always_ff @(posedge clk) begin
    if (!rst_n) skipped <= 1'b0;
    else if (wide && LANE == 1) skipped <= peak && (&busy_next_odd);
    else skipped <= peak && (&busy_next);
  end

  // GENERATORS
  for (genvar g = 0; g < CFR_GENERATORS; g++) begin : g_gen
    hdp_cfr_pulse_gen #(
        .TERM_W   (TERM_W),
        .WIDE_MODE(WIDE_MODE),
        .LANE     (LANE)
    ) u_gen (
        .clk          (clk),
        .rst_n        (rst_n),
        .wide         (wide),
        .start        (start[g]),
        .start_odd    (start_odd),
        .next_odd     (next_odd),
        .excess       (excess_line[2]),
        .next_excess  (excess_line[1]),
        .tap0_term_i  (tap0_term_i),
        .tap0_term_q  (tap0_term_q),
        .tap0         (tap0),
        .tap1         (tap1),
        .tap2         (tap2),
        .read_tap     (read_tap[g]),
        .read_busy    (read_busy[g]),
        .read_odd     (read_odd[g]),
        .read_data    (read_data[g]),
        .busy         (busy[g]),
        .busy_next    (busy_next[g]),
        .busy_odd     (busy_odd[g]),
        .busy_next_odd(busy_next_odd[g]),
        .term_i       (term_i[g]),
        .term_q       (term_q[g])
    );
  end

  // OUTPUT SUM AND SATURATION
  function automatic logic signed [SAMPLE_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SAMPLE_MAX) return SAMPLE_W'(SAMPLE_MAX);
    if (value < SAMPLE_MIN) return SAMPLE_W'(SAMPLE_MIN);
    return value[SAMPLE_W-1:0];
  endfunction

  // In wide mode the sum is formed at cycle 28 from a shorter main-path delay.
  assign sum_valid = wide ? side_line[WIDE_SUM_AT].valid : side_line[SUM_AT].valid;

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] acc_i;
    logic signed [SUM_W-1:0] acc_q;
    acc_i = SUM_W'(line_out.i);
    acc_q = SUM_W'(line_out.q);
    for (int g = 0; g < CFR_GENERATORS; g++) begin
      acc_i = acc_i - SUM_W'(term_i[g]);
      acc_q = acc_q - SUM_W'(term_q[g]);
    end
    if (!rst_n) begin
      out_data <= '0;
    end else if (sum_valid) begin
      out_data.i <= saturate(acc_i);
      out_data.q <= saturate(acc_q);
    end else begin
      out_data <= '0;
    end
  end

  assign out_side = wide ? side_line[LAT_CFR_STAGE_WIDE] : side_line[LAT_CFR_STAGE];

endmodule
