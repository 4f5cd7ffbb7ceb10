// Flat-port wrapper that lets the unit bench drive hdp_cfr.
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
    output logic [          31:0]                skipped
);

  hdp_cfg_if #(.NUM_CHANNELS(NUM_CHANNELS)) cfg ();
  hdp_pulse_wr_if pulse_wr ();
  hdp_sample_if sample_in ();
  hdp_sample_if sample_out ();

  always_comb begin
    cfg.glob = '0;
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
      .out     (sample_out.src)
  );

endmodule
