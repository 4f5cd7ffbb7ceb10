// Output protection of one channel: TDD gating, power limit with gain ramp, counters and meters.
module hdp_prot
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,
    hdp_cfg_if.prot cfg,
    input logic clear,  // pulse, drops the trip and restarts the limiter
    hdp_sample_if.dst in,
    input logic in_sat,  // the input sample was clipped upstream
    hdp_sample_if.dst source,  // channel input, for the input meter
    output logic plim_trip,
    output logic [2*SAMPLE_W-1:0] tx_out_data,  // {q, i}
    output logic tx_out_valid
);

  if (CHANNEL >= NUM_CHANNELS) begin : g_channel_check
    $error("hdp_prot CHANNEL out of range");
  end

  localparam int unsigned GAIN_W = 5;
  localparam int unsigned GAIN_SHIFT = 4;
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1 << GAIN_SHIFT);
  localparam int unsigned SCALED_W = SAMPLE_W + GAIN_W + 1;
  localparam int unsigned STAGES = LAT_PROT + LAT_EGRESS;

  // SIDEBAND
  hdp_side_t side_q[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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

  // OUTPUT GAIN
  logic [GAIN_W-1:0] gain_q;
  logic signed [SCALED_W-1:0] scaled_i_q;
  logic signed [SCALED_W-1:0] scaled_q_q;
  hdp_iq_t ramped_q;
  hdp_iq_t delayed_q;
  logic tripped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_q <= GAIN_ONE;
    end else if (tripped_q) begin
      if (gain_q != '0) gain_q <= gain_q - 1'b1;
    end else if (gain_q != GAIN_ONE) begin
      gain_q <= gain_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    scaled_i_q <= gated_q.i * $signed({1'b0, gain_q}) + SCALED_W'(1 << (GAIN_SHIFT - 1));
    scaled_q_q <= gated_q.q * $signed({1'b0, gain_q}) + SCALED_W'(1 << (GAIN_SHIFT - 1));
    ramped_q.i <= SAMPLE_W'(scaled_i_q >>> GAIN_SHIFT);
    ramped_q.q <= SAMPLE_W'(scaled_q_q >>> GAIN_SHIFT);
    delayed_q  <= ramped_q;
  end

  // EGRESS REGISTER
  // Reset and gated by valid, because samples in flight at a reset leave with valid low.
  always_ff @(posedge clk) begin
    if (!rst_n) tx_out_data <= '0;
    else tx_out_data <= side_q[STAGES-2].valid ? delayed_q : '0;
  end

  assign tx_out_valid = side_q[STAGES-1].valid;

  // POWER LIMIT
  logic [31:0] power_in;
  logic [31:0] power_out;
  logic over;

  hdp_prot_square u_square_in (
      .clk(clk),
      .rst_n(rst_n),
      .sample(source.data),
      .valid(source.side.valid),
      .power(power_in)
  );

  hdp_prot_square u_square_out (
      .clk(clk),
      .rst_n(rst_n),
      .sample(hdp_iq_t'(tx_out_data)),
      .valid(tx_out_valid),
      .power(power_out)
  );

  hdp_prot_limit u_limit (
      .clk(clk),
      .rst_n(rst_n),
      .restart(clear),
      .enable(cfg.chan[CHANNEL].plim_enable),
      .block_log2(cfg.chan[CHANNEL].plim_block_log2),
      .threshold(cfg.chan[CHANNEL].plim_threshold),
      .power(power_out),
      .over(over)
  );

  // A trip in the cycle of a CLEAR wins, as the sequencer keeps the channel in FAULT then.
  always_ff @(posedge clk) begin
    if (!rst_n) tripped_q <= 1'b0;
    else if (over) tripped_q <= 1'b1;
    else if (clear) tripped_q <= 1'b0;
  end

  assign plim_trip = tripped_q;

  // METERS
  hdp_prot_meter u_meter_in (
      .clk(clk),
      .rst_n(rst_n),
      .window_log2(cfg.chan[CHANNEL].meter_log2),
      .power(power_in),
      .mean(cfg.meter_in[CHANNEL])
  );

  hdp_prot_meter u_meter_out (
      .clk(clk),
      .rst_n(rst_n),
      .window_log2(cfg.chan[CHANNEL].meter_log2),
      .power(power_out),
      .mean(cfg.meter_out[CHANNEL])
  );

  // SATURATION COUNTER
  logic [31:0] sat_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) sat_count_q <= '0;
    else if (in_sat && in.side.valid && sat_count_q != '1) sat_count_q <= sat_count_q + 1'b1;
  end

  assign cfg.sat_count[CHANNEL] = sat_count_q;

endmodule
