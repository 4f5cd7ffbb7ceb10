// Output protection of one channel: TDD gating, power limit with gain ramp, counters and meters.
module hdp_prot
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned WIDE_MODE = 0
) (
    input logic clk,
    input logic rst_n,
    hdp_cfg_if.prot cfg,
    input logic clear,  // pulse, drops the trip and restarts the limiter
    hdp_sample_if.dst in,
    input logic in_sat,  // the input sample was clipped upstream
    hdp_sample_if.dst source,  // channel input, for the input meter
    hdp_prot_link_if.src link_out,  // to the partner lane
    hdp_prot_link_if.dst link_in,  // from the partner lane
    output logic plim_trip,
    output logic [2*SAMPLE_W-1:0] tx_out_data,  // {q, i}
    output logic tx_out_valid
);

  if (CHANNEL >= NUM_CHANNELS) begin : g_channel_check
    $error("hdp_prot CHANNEL out of range");
  end

  localparam bit WIDE = WIDE_MODE != 0;
  localparam bit ODD_LANE = CHANNEL % 2 == 1;
  localparam int unsigned POWER_W = 32 + 32'(WIDE);
  localparam int unsigned GAIN_W = 5;
  localparam int unsigned GAIN_SHIFT = 4;
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1 << GAIN_SHIFT);
  localparam int unsigned SCALED_W = SAMPLE_W + GAIN_W + 1;
  localparam int unsigned STAGES = LAT_PROT + LAT_EGRESS;

  function automatic logic [GAIN_W-1:0] gain_step(input logic [GAIN_W-1:0] level, input logic down);
    if (down) return level == '0 ? '0 : level - 1'b1;
    return level == GAIN_ONE ? GAIN_ONE : level + 1'b1;
  endfunction

  // LANE ROLE
  // The flush of a mode change resets the lane like rst_n. The limiter, meters and counter of an
  // odd lane stay in reset while it is paired, because the even lane keeps them for the
  // transmitter.
  logic wide;
  logic lane_rst_n;
  logic owner_rst_n;
  logic odd_paired;

  if (WIDE) begin : g_wide_role
    assign wide = cfg.wide[CHANNEL];
    assign lane_rst_n = rst_n && !cfg.flush[CHANNEL];
    assign odd_paired = ODD_LANE && wide;
  end else begin : g_narrow_role
    assign wide = 1'b0;
    assign lane_rst_n = rst_n;
    assign odd_paired = 1'b0;
  end

  assign owner_rst_n = lane_rst_n && !odd_paired;

  // SIDEBAND
  hdp_side_t side_q[STAGES];

  always_ff @(posedge clk) begin
    if (!lane_rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) side_q[stage] <= '0;
    end else begin
      side_q[0] <= in.side;
      for (int unsigned stage = 1; stage < STAGES; stage++) side_q[stage] <= side_q[stage-1];
    end
  end

  // TDD GATING
  hdp_iq_t gated_q;

  always_ff @(posedge clk) begin
    gated_q <= in.side.tdd && in.side.valid ? in.data : '0;
  end

  // GAIN LEVEL
  // A wide transmitter steps its level once per sample, so the even lane steps twice per beat and
  // hands the odd lane the level one step past its own.
  logic [GAIN_W-1:0] gain_q;
  logic [GAIN_W-1:0] gain_next;
  logic [GAIN_W-1:0] level;
  logic tripped_q;
  logic tripped_next;
  logic over;

  // A trip in the cycle of a CLEAR wins, as the sequencer keeps the channel in FAULT then.
  assign tripped_next = over ? 1'b1 : clear ? 1'b0 : tripped_q;

  if (WIDE) begin : g_wide_gain
    logic [GAIN_W-1:0] odd_level_q;

    assign gain_next = wide ? gain_step(
        gain_step(gain_q, tripped_q), tripped_q
    ) : gain_step(
        gain_q, tripped_q
    );

    always_ff @(posedge clk) begin
      if (!owner_rst_n) odd_level_q <= GAIN_ONE;
      else odd_level_q <= gain_step(gain_next, tripped_next);
    end

    assign link_out.odd_level = odd_level_q;
    assign level = odd_paired ? link_in.odd_level : gain_q;
  end else begin : g_narrow_gain
    assign gain_next = gain_step(gain_q, tripped_q);
    assign link_out.odd_level = gain_q;
    assign level = gain_q;

    /* verilator lint_off UNUSEDSIGNAL */
    logic [GAIN_W-1:0] unused_level;  // no partner lane in this build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_level = link_in.odd_level;
  end

  always_ff @(posedge clk) begin
    if (!owner_rst_n) begin
      gain_q    <= GAIN_ONE;
      tripped_q <= 1'b0;
    end else begin
      gain_q    <= gain_next;
      tripped_q <= tripped_next;
    end
  end

  assign plim_trip = tripped_q;

  // OUTPUT GAIN
  logic signed [SCALED_W-1:0] scaled_i_q;
  logic signed [SCALED_W-1:0] scaled_q_q;
  hdp_iq_t ramped_q;
  hdp_iq_t delayed_q;

  always_ff @(posedge clk) begin
    scaled_i_q <= gated_q.i * $signed({1'b0, level}) + SCALED_W'(1 << (GAIN_SHIFT - 1));
    scaled_q_q <= gated_q.q * $signed({1'b0, level}) + SCALED_W'(1 << (GAIN_SHIFT - 1));
    ramped_q.i <= SAMPLE_W'(scaled_i_q >>> GAIN_SHIFT);
    ramped_q.q <= SAMPLE_W'(scaled_q_q >>> GAIN_SHIFT);
    delayed_q  <= ramped_q;
  end

  // EGRESS REGISTER
  // Reset and gated by valid, because samples in flight at a reset leave with valid low.
  always_ff @(posedge clk) begin
    if (!lane_rst_n) tx_out_data <= '0;
    else tx_out_data <= side_q[STAGES-2].valid ? delayed_q : '0;
  end

  assign tx_out_valid = side_q[STAGES-1].valid;

  // POWERS
  // The even lane of a wide pair adds the odd lane's squares of the same beat.
  logic [POWER_W-1:0] power_in;
  logic [POWER_W-1:0] power_out;
  logic add_partner;

  assign add_partner = wide && !ODD_LANE;

  hdp_prot_square #(
      .WIDE_MODE(WIDE),
      .POWER_W  (POWER_W)
  ) u_square_in (
      .clk(clk),
      .rst_n(lane_rst_n),
      .sample(source.data),
      .valid(source.side.valid),
      .wide(add_partner),
      .partner_square(link_in.square_in),
      .square(link_out.square_in),
      .power(power_in)
  );

  hdp_prot_square #(
      .WIDE_MODE(WIDE),
      .POWER_W  (POWER_W)
  ) u_square_out (
      .clk(clk),
      .rst_n(lane_rst_n),
      .sample(hdp_iq_t'(tx_out_data)),
      .valid(tx_out_valid),
      .wide(add_partner),
      .partner_square(link_in.square_out),
      .square(link_out.square_out),
      .power(power_out)
  );

  // POWER LIMIT
  hdp_prot_limit #(
      .WIDE_MODE(WIDE),
      .POWER_W  (POWER_W)
  ) u_limit (
      .clk(clk),
      .rst_n(owner_rst_n),
      .restart(clear),
      .enable(cfg.chan[CHANNEL].plim_enable),
      .wide(wide),
      .block_log2(cfg.chan[CHANNEL].plim_block_log2),
      .threshold(cfg.chan[CHANNEL].plim_threshold),
      .power(power_out),
      .over(over)
  );

  // METERS
  hdp_prot_meter #(
      .WIDE_MODE(WIDE),
      .POWER_W  (POWER_W)
  ) u_meter_in (
      .clk(clk),
      .rst_n(owner_rst_n),
      .wide(wide),
      .window_log2(cfg.chan[CHANNEL].meter_log2),
      .power(power_in),
      .mean(cfg.meter_in[CHANNEL])
  );

  hdp_prot_meter #(
      .WIDE_MODE(WIDE),
      .POWER_W  (POWER_W)
  ) u_meter_out (
      .clk(clk),
      .rst_n(owner_rst_n),
      .wide(wide),
      .window_log2(cfg.chan[CHANNEL].meter_log2),
      .power(power_out),
      .mean(cfg.meter_out[CHANNEL])
  );

  // SATURATION COUNTER
  logic [31:0] sat_count_q;
  logic clipped;

  assign clipped = in_sat && in.side.valid;

  if (WIDE) begin : g_wide_count
    // Both lanes' clip flags are registered, so the count follows one cycle later in wide mode.
    logic clipped_q;
    logic [1:0] increment;
    logic [32:0] sum;

    always_ff @(posedge clk) begin
      if (!lane_rst_n) clipped_q <= 1'b0;
      else clipped_q <= clipped;
    end

    assign link_out.clipped = clipped_q;
    assign increment = wide ? 2'(clipped_q) + 2'(link_in.clipped) : 2'(clipped);
    assign sum = 33'(sat_count_q) + 33'(increment);

    always_ff @(posedge clk) begin
      if (!owner_rst_n || clear) sat_count_q <= '0;
      else sat_count_q <= sum[32] ? '1 : sum[31:0];
    end
  end else begin : g_narrow_count
    assign link_out.clipped = clipped;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_clipped;  // no partner lane in this build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_clipped = link_in.clipped;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) sat_count_q <= '0;
      else if (clipped && sat_count_q != '1) sat_count_q <= sat_count_q + 1'b1;
    end
  end

  assign cfg.sat_count[CHANNEL] = sat_count_q;

endmodule
