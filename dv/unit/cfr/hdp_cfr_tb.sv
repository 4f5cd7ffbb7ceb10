// Flat-port wrapper that lets the unit bench drive a narrow hdp_cfr and a wide pair.
module hdp_cfr_tb
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned CHANNEL = 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [CFR_STAGES-1:0][ SAMPLE_W-1:0] threshold,
    input  logic [CFR_STAGES-1:0][CFR_WIN_W-1:0] window,
    input  logic                                 pulse_valid,
    input  logic [ CHANNEL_W-1:0]                pulse_channel,
    input  logic                                 pulse_stage,
    input  logic [ CFR_TAP_W-1:0]                pulse_tap,
    input  logic [2*SAMPLE_W-1:0]                pulse_data,
    input  logic [2*SAMPLE_W-1:0]                in_data,
    input  logic [           3:0]                in_side,
    output logic [2*SAMPLE_W-1:0]                out_data,
    output logic [           3:0]                out_side,
    output logic [          31:0]                skipped,

    // wide pair, channels 0 and 1
    input  logic                                 wide,
    input  logic                                 flush,
    input  logic [CFR_STAGES-1:0][ SAMPLE_W-1:0] wide_threshold,
    input  logic [CFR_STAGES-1:0][CFR_WIN_W-1:0] wide_window,
    input  logic [2*SAMPLE_W-1:0]                even_data,
    input  logic [           3:0]                even_side,
    input  logic [2*SAMPLE_W-1:0]                odd_data,
    input  logic [           3:0]                odd_side,
    output logic [2*SAMPLE_W-1:0]                even_out_data,
    output logic [           3:0]                even_out_side,
    output logic [2*SAMPLE_W-1:0]                odd_out_data,
    output logic [           3:0]                odd_out_side,
    output logic [          31:0]                even_skipped,
    output logic [          31:0]                odd_skipped
);

  localparam int unsigned PAIR_CHANNELS = 2;

  hdp_cfg_if #(.NUM_CHANNELS(NUM_CHANNELS)) cfg ();
  hdp_cfg_if #(.NUM_CHANNELS(PAIR_CHANNELS)) pair_cfg ();
  hdp_pulse_wr_if pulse_wr ();
  hdp_sample_if sample_in ();
  hdp_sample_if sample_out ();
  hdp_sample_if lane_in[PAIR_CHANNELS] ();
  hdp_sample_if lane_out[PAIR_CHANNELS] ();
  hdp_cfr_link_if self_link ();
  hdp_cfr_link_if pair_link[PAIR_CHANNELS] ();

  // NARROW BUILD
  always_comb begin
    cfg.glob  = '0;
    cfg.wide  = '0;
    cfg.flush = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cfg.chan[ch] = '0;
      cfg.chan[ch].cfr_threshold = {CFR_STAGES{16'hFFFF}};
    end
    cfg.chan[CHANNEL].cfr_threshold = threshold;
    cfg.chan[CHANNEL].cfr_window = window;
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_tie
    if (ch != CHANNEL) begin : g_other
      assign cfg.cfr_skipped[ch] = '0;
    end
  end

  assign pulse_wr.valid = pulse_valid;
  assign pulse_wr.channel = pulse_channel;
  assign pulse_wr.stage = pulse_stage;
  assign pulse_wr.tap = pulse_tap;
  assign pulse_wr.data = pulse_data;
  assign sample_in.data = in_data;
  assign sample_in.side = in_side;
  assign out_data = sample_out.data;
  assign out_side = sample_out.side;
  assign skipped = cfg.cfr_skipped[CHANNEL];

  hdp_cfr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHANNEL(CHANNEL)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.cfr),
      .pulse_wr(pulse_wr.dst),
      .in      (sample_in.dst),
      .out     (sample_out.src),
      .link_out(self_link.src),
      .link_in (self_link.dst)
  );

  // WIDE PAIR
  // While the pair is narrow, lane 1 runs the narrow stimulus beside u_dut, so that the bench
  // can compare a wide-capable build in narrow mode with the narrow build.
  always_comb begin
    pair_cfg.glob = '0;
    pair_cfg.wide = {PAIR_CHANNELS{wide}};
    pair_cfg.flush = {PAIR_CHANNELS{flush}};
    pair_cfg.chan = '0;
    pair_cfg.chan[0].cfr_threshold = wide_threshold;
    pair_cfg.chan[0].cfr_window = wide_window;
    pair_cfg.chan[1].cfr_threshold = wide ? wide_threshold : threshold;
    pair_cfg.chan[1].cfr_window = wide ? wide_window : window;
  end

  assign lane_in[0].data = even_data;
  assign lane_in[0].side = even_side;
  assign lane_in[1].data = wide ? odd_data : in_data;
  assign lane_in[1].side = wide ? odd_side : in_side;
  assign even_out_data = lane_out[0].data;
  assign even_out_side = lane_out[0].side;
  assign odd_out_data = lane_out[1].data;
  assign odd_out_side = lane_out[1].side;
  assign even_skipped = pair_cfg.cfr_skipped[0];
  assign odd_skipped = pair_cfg.cfr_skipped[1];

  for (genvar ch = 0; ch < PAIR_CHANNELS; ch++) begin : g_lane
    hdp_cfr #(
        .NUM_CHANNELS(PAIR_CHANNELS),
        .CHANNEL(ch),
        .WIDE_MODE(1)
    ) u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .cfg     (pair_cfg.cfr),
        .pulse_wr(pulse_wr.dst),
        .in      (lane_in[ch].dst),
        .out     (lane_out[ch].src),
        .link_out(pair_link[ch].src),
        .link_in (pair_link[ch^1].dst)
    );
  end

endmodule
