// Memory-polynomial actuator of one channel, with two table banks and a sample-exact swap.
module hdp_mpoly
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 0,
    parameter int unsigned WIDE_MODE = 0
) (
    input logic clk,
    input logic rst_n,
    hdp_cfg_if.unit cfg,
    hdp_tbl_wr_if.dst tbl_wr,
    hdp_bank_if.poly bank,
    hdp_sample_if.dst in,
    input logic in_sat,  // the input sample was clipped upstream
    hdp_sample_if.src out,
    output logic out_sat,  // clipped here or upstream
    hdp_mpoly_link_if.src link_out,  // to the partner lane
    hdp_mpoly_link_if.dst link_in  // from the partner lane
);

  if (CHANNEL >= NUM_CHANNELS) begin : g_channel_check
    $error("hdp_mpoly CHANNEL out of range");
  end

  localparam int unsigned LATENCY = lat_mpoly(CROSS_TERMS);

  // LANE ROLE
  // The flush of a mode change resets the lane like rst_n. While paired, the odd lane takes the
  // writes and clears of the even channel and ignores its own.
  logic lane_rst_n;
  logic wide;
  logic clear;
  logic [CHANNEL_W-1:0] write_channel;

  if (WIDE_MODE != 0) begin : g_wide_role
    localparam int unsigned EVEN_CHANNEL = CHANNEL - CHANNEL % 2;

    assign lane_rst_n = rst_n && !cfg.flush[CHANNEL];
    assign wide = cfg.wide[CHANNEL];
    assign clear = wide ? bank.clear[EVEN_CHANNEL] : bank.clear[CHANNEL];
    assign write_channel = wide ? CHANNEL_W'(EVEN_CHANNEL) : CHANNEL_W'(CHANNEL);
  end else begin : g_narrow_role
    assign lane_rst_n = rst_n;
    assign wide = 1'b0;
    assign clear = bank.clear[CHANNEL];
    assign write_channel = CHANNEL_W'(CHANNEL);
  end

  // SHADOW WRITE DECODE
  logic write;
  logic write_pairing;
  logic tap_in_range;
  logic own_channel;
  logic active;
  logic swapped;
  logic core_sat;

  assign own_channel = !tbl_wr.replica && tbl_wr.channel == write_channel;

  if (CROSS_TERMS > 0) begin : g_cross_decode
    assign tap_in_range = tbl_wr.cross_term ? 32'(tbl_wr.tap) < CROSS_TERMS :
        32'(tbl_wr.tap) < MEMORY_DEPTH;
  end else begin : g_memory_decode
    assign tap_in_range = 32'(tbl_wr.tap) < MEMORY_DEPTH;
  end

  assign write = tbl_wr.valid && own_channel && tbl_wr.stage == STAGE_POLY && tap_in_range;
  assign write_pairing = tbl_wr.pairing_wr && own_channel && (CROSS_TERMS > 0);

  hdp_mpoly_core #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS(CROSS_TERMS),
      .BANKS(2),
      .WIDE_MODE(WIDE_MODE != 0),
      .ODD_LANE(CHANNEL % 2 == 1)
  ) u_core (
      .clk(clk),
      .rst_n(lane_rst_n),
      .wide(wide),
      .wr_en(write),
      .wr_cross(tbl_wr.cross_term && CROSS_TERMS > 0),
      .wr_tap(tbl_wr.tap),
      .wr_node(tbl_wr.node),
      .wr_data(tbl_wr.data),
      .pairing_wr(write_pairing),
      .pairing(tbl_wr.pairing),
      .set_identity(clear),
      .in_data(in.data),
      .in_side(in.side),
      .out_data(out.data),
      .out_side(out.side),
      .out_sat(core_sat),
      .active(active),
      .swapped(swapped),
      .partner_data(link_in.data),
      .partner_index(link_in.index),
      .partner_frac(link_in.frac),
      .partner_select(link_in.select),
      .partner_tag(link_in.tag),
      .partner_identity(link_in.identity),
      .partner_pairing(link_in.pairing),
      .line_data(link_out.data),
      .line_index(link_out.index),
      .line_frac(link_out.frac),
      .head_tag(link_out.tag),
      .identity(link_out.identity),
      .pairing_state(link_out.pairing)
  );

  assign link_out.select = active;

  assign bank.poly_active[CHANNEL] = active;
  assign bank.poly_swapped[CHANNEL] = swapped;

  // UPSTREAM CLIP FLAG
  logic [LATENCY-1:0] sat_q;

  always_ff @(posedge clk) begin
    if (!lane_rst_n) sat_q <= '0;
    else sat_q <= {sat_q[LATENCY-2:0], in_sat};
  end

  assign out_sat = sat_q[LATENCY-1] | core_sat;

endmodule
