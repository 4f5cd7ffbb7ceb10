// Assertions on protection latency, gating, the trip latch and the gain ramp.
module hdp_prot_chk
  import hdp_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input hdp_side_t                  in_side,      // the swap tags end before protection
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       plim_trip,
    input logic      [           4:0] gain_q,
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
  trip_held :
  assert property (@(posedge clk) disable iff (!rst_n) plim_trip && !clear |=> plim_trip);

  gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) gain_q <= 5'd16);

  gain_falls_when_tripped :
  assert property (@(posedge clk) disable iff (!rst_n)
      plim_trip && gain_q != '0 |=> gain_q == $past(
      gain_q
  ) - 1'b1);

endmodule

bind hdp_prot hdp_prot_chk u_prot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_side(in.side),
    .plim_trip(plim_trip),
    .gain_q(gain_q),
    .tx_out_data(tx_out_data),
    .tx_out_valid(tx_out_valid)
);
