// Assertions on protection latency, gating, the trip latch and the gain ramp.
module hdp_prot_chk
  import hdp_pkg::*;
#(
    parameter bit WIDE_MODE = 1'b0,
    parameter bit ODD_LANE  = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input hdp_side_t                  in_side,        // the swap tags end before protection
    input logic                       wide,           // constant low in a narrow build
    input logic      [           4:0] partner_level,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       plim_trip,
    input logic      [           4:0] gain_q,
    input logic      [           4:0] level,
    input logic      [2*SAMPLE_W-1:0] tx_out_data,
    input logic                       tx_out_valid
);

  localparam int unsigned STAGES = LAT_PROT + LAT_EGRESS;

  // CYCLES SINCE RESET
  logic [3:0] settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_q <= '0;
    else if (settled_q != '1) settled_q <= settled_q + 1'b1;
  end

  // LATENCY AND GATING
  valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q > 4'(STAGES) |-> tx_out_valid == $past(
      in_side.valid, STAGES
  ))
  else $error("protection changed the valid bit or its latency");

  gated_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q > 4'(STAGES) && !$past(
      in_side.tdd && in_side.valid, STAGES
  ) |-> tx_out_data == '0)
  else $error("a gap or TDD-off sample left protection non-zero");

  // TRIP AND RAMP
  logic [4:0] fall;  // level steps per cycle

  assign fall = WIDE_MODE && wide && !ODD_LANE ? 5'd2 : 5'd1;

  trip_held :
  assert property (@(posedge clk) disable iff (!rst_n) plim_trip && !clear |=> plim_trip);

  gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) gain_q <= 5'd16 && level <= 5'd16);

  gain_falls_when_tripped :
  assert property (@(posedge clk) disable iff (!rst_n)
      plim_trip && gain_q != '0 |=> gain_q == ($past(
      gain_q
  ) > $past(
      fall
  ) ? $past(
      gain_q
  ) - $past(
      fall
  ) : '0));

  // WIDE PAIR
  // The odd sample of a beat is scaled one step past the even sample, and only the even lane trips.
  if (WIDE_MODE && ODD_LANE) begin : g_odd
    odd_lane_never_trips :
    assert property (@(posedge clk) disable iff (!rst_n) wide |-> !plim_trip)
    else $error("the odd lane of a wide pair tripped");

    odd_level_from_partner :
    assert property (@(posedge clk) disable iff (!rst_n) wide |-> level == partner_level);
  end else if (WIDE_MODE) begin : g_even
    odd_level_one_step :
    assert property (@(posedge clk) disable iff (!rst_n) partner_level == (plim_trip ?
        (gain_q == '0 ? '0 : gain_q - 1'b1) : (gain_q == 5'd16 ? gain_q : gain_q + 1'b1)))
    else $error("the odd sample of a beat is not one gain step past the even sample");
  end

endmodule

bind hdp_prot hdp_prot_chk #(
    .WIDE_MODE(WIDE),
    .ODD_LANE (ODD_LANE)
) u_prot_chk (
    .clk(clk),
    .rst_n(lane_rst_n),
    .clear(clear),
    .in_side(in.side),
    .wide(wide),
    .partner_level(ODD_LANE ? link_in.odd_level : link_out.odd_level),
    .plim_trip(plim_trip),
    .gain_q(gain_q),
    .level(level),
    .tx_out_data(tx_out_data),
    .tx_out_valid(tx_out_valid)
);
