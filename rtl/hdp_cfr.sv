// Two-stage crest-factor reduction of one transmitter.
module hdp_cfr
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned WIDE_MODE = 0
) (
    input logic               clk,
    input logic               rst_n,
          hdp_cfg_if.cfr      cfg,
          hdp_pulse_wr_if.dst pulse_wr,
          hdp_sample_if.dst   in,
          hdp_sample_if.src   out,
          hdp_cfr_link_if.src link_out,
          hdp_cfr_link_if.dst link_in
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LINE_DELAY = 36;  // late tap to output sum of a stage
  localparam int unsigned TERM_W = SAMPLE_W + 3;
  localparam int unsigned WIDE_LINE_DELAY = 21;  // the same in wide mode
  localparam int unsigned LANE = CHANNEL % LANES;
  localparam int unsigned LINK_DEPTH = CFR_WIN_MAX / 2 + 1;

  if (CHANNEL >= NUM_CHANNELS) begin : g_bad_channel
    $error("hdp_cfr: CHANNEL %0d out of range", CHANNEL);
  end

  hdp_iq_t stage_in_data[CFR_STAGES];
  hdp_side_t stage_in_side[CFR_STAGES];
  hdp_iq_t stage_out_data[CFR_STAGES];
  hdp_side_t stage_out_side[CFR_STAGES];
  logic [CFR_STAGES-1:0] skipped;
  logic [COUNT_W-1:0] skipped_count;
  hdp_iq_t [CFR_STAGES-1:0] line_in;
  hdp_iq_t [CFR_STAGES-1:0] line_out;
  logic [CFR_STAGES-1:0][2*SAMPLE_W-1:0] power;
  logic [CFR_STAGES-1:0][SAMPLE_W-2:0] threshold_r;
  hdp_iq_t [CFR_STAGES-1:0] x_early;
  hdp_iq_t [CFR_STAGES-1:0] x_late;
  hdp_iq_t [CFR_STAGES-1:0] tap0;
  hdp_iq_t [CFR_STAGES-1:0] excess;
  logic signed [CFR_STAGES-1:0][TERM_W-1:0] tap0_term_i;
  logic signed [CFR_STAGES-1:0][TERM_W-1:0] tap0_term_q;
  logic pulse_mine;
  logic wide;
  logic clear_n;  // reset or the flush of a mode change
  logic [CFR_STAGES-1:0][LINK_DEPTH-1:0][2*SAMPLE_W-1:0] own_power;
  logic [CFR_STAGES-1:0][CFR_WIN_MAX:1] own_below;
  logic [CFR_STAGES-1:0] own_peak;
  logic [CFR_STAGES-1:0] own_aligned;
  logic [CFR_STAGES-1:0][3:0] own_shift;
  logic [CFR_STAGES-1:0][7:0] own_index;
  logic [CFR_STAGES-1:0][17:0] own_mant;
  hdp_iq_t served_excess;
  logic signed [TERM_W-1:0] served_term_i;
  logic signed [TERM_W-1:0] served_term_q;
  hdp_iq_t [CFR_STAGES-1:0] stage_excess;
  logic signed [CFR_STAGES-1:0][TERM_W-1:0] stage_term_i;
  logic signed [CFR_STAGES-1:0][TERM_W-1:0] stage_term_q;

  // MODE
  // A wide lane 2k+1 takes the pulse writes of channel 2k. The flush of a mode change clears
  // everything that reset clears.
  if (WIDE_MODE != 0) begin : g_wide_mode
    logic [CHANNEL_W-1:0] pulse_channel;

    assign wide = cfg.wide[CHANNEL];
    assign clear_n = rst_n && !cfg.flush[CHANNEL];
    assign pulse_channel = wide ? CHANNEL_W'(CHANNEL - LANE) : CHANNEL_W'(CHANNEL);
    assign pulse_mine = pulse_wr.valid && pulse_wr.channel == pulse_channel;
  end else begin : g_narrow_mode
    assign wide = 1'b0;
    assign clear_n = rst_n;
    assign pulse_mine = pulse_wr.valid && pulse_wr.channel == CHANNEL_W'(CHANNEL);
  end

  // STAGES
  always_comb begin
    stage_in_data[0] = in.data;
    stage_in_side[0] = in.side;
    for (int s = 1; s < CFR_STAGES; s++) begin
      stage_in_data[s] = stage_out_data[s-1];
      stage_in_side[s] = stage_out_side[s-1];
    end
  end

  for (genvar s = 0; s < CFR_STAGES; s++) begin : g_stage
    hdp_cfr_stage #(
        .LINE_DELAY(LINE_DELAY),
        .TERM_W    (TERM_W),
        .WIDE_MODE (WIDE_MODE),
        .LANE      (LANE),
        .LINK_DEPTH(LINK_DEPTH)
    ) u_stage (
        .clk            (clk),
        .rst_n          (clear_n),
        .wide           (wide),
        .threshold      (cfg.chan[CHANNEL].cfr_threshold[s]),
        .window         (cfg.chan[CHANNEL].cfr_window[s]),
        .pulse_write    (pulse_mine && pulse_wr.stage == 1'(s)),
        .pulse_tap      (pulse_wr.tap),
        .pulse_data     (pulse_wr.data),
        .in_data        (stage_in_data[s]),
        .in_side        (stage_in_side[s]),
        .line_in        (line_in[s]),
        .line_out       (line_out[s]),
        .power          (power[s]),
        .threshold_r    (threshold_r[s]),
        .x_early        (x_early[s]),
        .x_late         (x_late[s]),
        .tap0           (tap0[s]),
        .excess         (stage_excess[s]),
        .tap0_term_i    (stage_term_i[s]),
        .tap0_term_q    (stage_term_q[s]),
        .out_data       (stage_out_data[s]),
        .out_side       (stage_out_side[s]),
        .skipped        (skipped[s]),
        .partner_power  (link_in.power[s]),
        .partner_below  (link_in.not_below[s]),
        .partner_peak   (link_in.peak[s]),
        .partner_aligned(link_in.peak_aligned[s]),
        .own_power      (own_power[s]),
        .own_below      (own_below[s]),
        .own_peak       (own_peak[s]),
        .own_aligned    (own_aligned[s])
    );

    // In wide mode stage s of both lanes takes its excess from the path of lane s.
    if (WIDE_MODE != 0) begin : g_wide_excess
      always_comb begin
        if (!wide) begin
          stage_excess[s] = excess[s];
          stage_term_i[s] = tap0_term_i[s];
          stage_term_q[s] = tap0_term_q[s];
        end else if (s == LANE) begin
          stage_excess[s] = served_excess;
          stage_term_i[s] = served_term_i;
          stage_term_q[s] = served_term_q;
        end else begin
          stage_excess[s] = link_in.excess;
          stage_term_i[s] = link_in.tap0_term_i;
          stage_term_q[s] = link_in.tap0_term_q;
        end
      end
    end else begin : g_narrow_excess
      assign stage_excess[s] = excess[s];
      assign stage_term_i[s] = tap0_term_i[s];
      assign stage_term_q[s] = tap0_term_q[s];
    end
  end

  // SHARED EXCESS
  hdp_cfr_excess #(
      .TERM_W   (TERM_W),
      .WIDE_MODE(WIDE_MODE),
      .LANE     (LANE)
  ) u_excess (
      .clk           (clk),
      .rst_n         (clear_n),
      .wide          (wide),
      .power         (power),
      .threshold     (threshold_r),
      .x_early       (x_early),
      .x_late        (x_late),
      .tap0          (tap0),
      .excess        (excess),
      .tap0_term_i   (tap0_term_i),
      .tap0_term_q   (tap0_term_q),
      .partner_power (link_in.power[LANE][0]),
      .partner_shift (link_in.shift[LANE]),
      .partner_index (link_in.index[LANE]),
      .partner_mant  (link_in.mant[LANE]),
      .partner_x_late(link_in.x_late[LANE]),
      .own_shift     (own_shift),
      .own_index     (own_index),
      .own_mant      (own_mant),
      .served_excess (served_excess),
      .served_term_i (served_term_i),
      .served_term_q (served_term_q)
  );

  // SHARED DELAY LINE
  hdp_cfr_delay #(
      .DELAY     (LINE_DELAY),
      .WIDE_DELAY((WIDE_MODE != 0) ? WIDE_LINE_DELAY : 0)
  ) u_delay (
      .clk     (clk),
      .rst_n   (clear_n),
      .wide    (wide),
      .in_data (line_in),
      .out_data(line_out)
  );

  assign out.data = stage_out_data[CFR_STAGES-1];
  assign out.side = stage_out_side[CFR_STAGES-1];

  // LINK
  // Every signal that crosses to the partner lane leaves a register of this lane.
  if (WIDE_MODE != 0) begin : g_link
    assign link_out.power = own_power;
    assign link_out.not_below = own_below;
    assign link_out.peak = own_peak;
    assign link_out.peak_aligned = own_aligned;
    assign link_out.skipped = skipped;
    assign link_out.shift = own_shift;
    assign link_out.index = own_index;
    assign link_out.mant = own_mant;
    assign link_out.x_late = x_late;
    assign link_out.excess = served_excess;
    assign link_out.tap0_term_i = served_term_i;
    assign link_out.tap0_term_q = served_term_q;
  end else begin : g_no_link
    logic unused_link;
    logic unused_own;

    assign unused_link = ^{link_in.power, link_in.not_below, link_in.peak, link_in.peak_aligned,
                           link_in.skipped, link_in.shift, link_in.index, link_in.mant, link_in.x_late,
                           link_in.excess, link_in.tap0_term_i, link_in.tap0_term_q};
    assign unused_own = ^{own_power, own_below, own_peak, own_aligned, own_shift, own_index, own_mant,
                          served_excess, served_term_i, served_term_q};
    assign link_out.power = '0;
    assign link_out.not_below = '0;
    assign link_out.peak = '0;
    assign link_out.peak_aligned = '0;
    assign link_out.skipped = '0;
    assign link_out.shift = '0;
    assign link_out.index = '0;
    assign link_out.mant = '0;
    assign link_out.x_late = '0;
    assign link_out.excess = '0;
    assign link_out.tap0_term_i = '0;
    assign link_out.tap0_term_q = '0;
  end

  // SKIPPED PEAKS
  // The even lane of a wide pair counts the skips of both lanes.
  always_ff @(posedge clk) begin
    logic [COUNT_W:0] next;
    next = (COUNT_W + 1)'(skipped_count);
    for (int s = 0; s < CFR_STAGES; s++) begin
      next = next + (COUNT_W + 1)'(skipped[s]);
      if (WIDE_MODE != 0 && LANE == 0 && wide) next = next + (COUNT_W + 1)'(link_in.skipped[s]);
    end
    if (!clear_n) skipped_count <= '0;
    else if (next[COUNT_W]) skipped_count <= '1;
    else skipped_count <= next[COUNT_W-1:0];
  end

  assign cfg.cfr_skipped[CHANNEL] = skipped_count;

endmodule
