// Memory-polynomial actuator of one channel, with two table banks and a sample-exact swap.
module hdp_mpoly
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned MEMORY_DEPTH = 3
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

  // SHADOW WRITE DECODE
  logic write;
  logic active;
  logic swapped;
  logic core_sat;

  assign write = tbl_wr.valid && !tbl_wr.replica && 32'(tbl_wr.channel) == CHANNEL &&
      tbl_wr.stage == STAGE_POLY && 32'(tbl_wr.tap) < MEMORY_DEPTH;

  hdp_mpoly_core #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .BANKS(2)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(write),
      .wr_tap(tbl_wr.tap),
      .wr_node(tbl_wr.node),
      .wr_data(tbl_wr.data),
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
  logic [LAT_MPOLY-1:0] sat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) sat_q <= '0;
    else sat_q <= {sat_q[LAT_MPOLY-2:0], in_sat};
  end

  assign out_sat = sat_q[LAT_MPOLY-1] | core_sat;

endmodule
