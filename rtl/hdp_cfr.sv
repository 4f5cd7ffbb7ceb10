// Two-stage crest-factor reduction of one transmitter.
module hdp_cfr
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0
) (
    input logic               clk,
    input logic               rst_n,
          hdp_cfg_if.cfr      cfg,
          hdp_pulse_wr_if.dst pulse_wr,
          hdp_sample_if.dst   in,
          hdp_sample_if.src   out
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LINE_DELAY = 36;  // late tap to output sum of a stage
  localparam int unsigned TERM_W = SAMPLE_W + 3;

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

  assign pulse_mine = pulse_wr.valid && pulse_wr.channel == CHANNEL_W'(CHANNEL);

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
        .TERM_W    (TERM_W)
    ) u_stage (
        .clk        (clk),
        .rst_n      (rst_n),
        .threshold  (cfg.chan[CHANNEL].cfr_threshold[s]),
        .window     (cfg.chan[CHANNEL].cfr_window[s]),
        .pulse_write(pulse_mine && pulse_wr.stage == 1'(s)),
        .pulse_tap  (pulse_wr.tap),
        .pulse_data (pulse_wr.data),
        .in_data    (stage_in_data[s]),
        .in_side    (stage_in_side[s]),
        .line_in    (line_in[s]),
        .line_out   (line_out[s]),
        .power      (power[s]),
        .threshold_r(threshold_r[s]),
        .x_early    (x_early[s]),
        .x_late     (x_late[s]),
        .tap0       (tap0[s]),
        .excess     (excess[s]),
        .tap0_term_i(tap0_term_i[s]),
        .tap0_term_q(tap0_term_q[s]),
        .out_data   (stage_out_data[s]),
        .out_side   (stage_out_side[s]),
        .skipped    (skipped[s])
    );
  end

  // SHARED EXCESS
  hdp_cfr_excess #(
      .TERM_W(TERM_W)
  ) u_excess (
      .clk        (clk),
      .rst_n      (rst_n),
      .power      (power),
      .threshold  (threshold_r),
      .x_early    (x_early),
      .x_late     (x_late),
      .tap0       (tap0),
      .excess     (excess),
      .tap0_term_i(tap0_term_i),
      .tap0_term_q(tap0_term_q)
  );

  // SHARED DELAY LINE
  hdp_cfr_delay #(
      .DELAY(LINE_DELAY)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (line_in),
      .out_data(line_out)
  );

  assign out.data = stage_out_data[CFR_STAGES-1];
  assign out.side = stage_out_side[CFR_STAGES-1];

  // SKIPPED PEAKS
  always_ff @(posedge clk) begin
    logic [COUNT_W:0] next;
    next = (COUNT_W + 1)'(skipped_count);
    for (int s = 0; s < CFR_STAGES; s++) begin
      next = next + (COUNT_W + 1)'(skipped[s]);
    end
    if (!rst_n) skipped_count <= '0;
    else if (next[COUNT_W]) skipped_count <= '1;
    else skipped_count <= next[COUNT_W-1:0];
  end

  assign cfg.cfr_skipped[CHANNEL] = skipped_count;

endmodule
