// Memory-polynomial actuator of one channel, with two table banks and a sample-exact swap.
module hdp_mpoly
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 0
) (
    input logic clk,
    input logic rst_n,
    hdp_tbl_wr_if.dst tbl_wr,
    hdp_bank_if.poly bank,
    hdp_sample_if.dst in,
    input logic in_sat,  // the input sample was clipped upstream
    hdp_sample_if.src out,
    output logic out_sat  // clipped here or upstream
);

  if (CHANNEL >= NUM_CHANNELS) begin : g_channel_check
    $error("hdp_mpoly CHANNEL out of range");
  end

  localparam int unsigned LATENCY = lat_mpoly(CROSS_TERMS);

  // SHADOW WRITE DECODE
  logic write;
  logic write_pairing;
  logic tap_in_range;
  logic own_channel;
  logic active;
  logic swapped;
  logic core_sat;

  assign own_channel = !tbl_wr.replica && 32'(tbl_wr.channel) == CHANNEL;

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
      .BANKS(2)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(write),
      .wr_cross(tbl_wr.cross_term && CROSS_TERMS > 0),
      .wr_tap(tbl_wr.tap),
      .wr_node(tbl_wr.node),
      .wr_data(tbl_wr.data),
      .pairing_wr(write_pairing),
      .pairing(tbl_wr.pairing),
      .set_identity(bank.clear[CHANNEL]),
      .in_data(in.data),
      .in_side(in.side),
      .out_data(out.data),
      .out_side(out.side),
      .out_sat(core_sat),
      .active(active),
      .swapped(swapped)
  );

  assign bank.poly_active[CHANNEL]  = active;
  assign bank.poly_swapped[CHANNEL] = swapped;

  // UPSTREAM CLIP FLAG
  logic [LATENCY-1:0] sat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) sat_q <= '0;
    else sat_q <= {sat_q[LATENCY-2:0], in_sat};
  end

  assign out_sat = sat_q[LATENCY-1] | core_sat;

endmodule
