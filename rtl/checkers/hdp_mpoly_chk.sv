// Assertions on the polynomial bank swap, shadow writes, latency and sideband.
module hdp_mpoly_chk
  import hdp_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input logic      clk,
    input logic      rst_n,
    input logic      select_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      read_bank,   // unused by the one-bank replica
    input logic      swap_tag,
    input logic      swapped_q,
    input logic      write_q,
    input logic      write_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input hdp_side_t in_side,
    input hdp_side_t out_side,
    input logic      out_sat
);

  // CYCLES SINCE RESET
  logic [7:0] settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_q <= '0;
    else if (settled_q != '1) settled_q <= settled_q + 1'b1;
  end

  // SIDEBAND HISTORY
  hdp_side_t history_q[LAT_MPOLY];

  always_ff @(posedge clk) begin
    history_q[0] <= in_side;
    for (int unsigned stage = 1; stage < LAT_MPOLY; stage++) history_q[stage] <= history_q[stage-1];
  end

  // BANK SELECT
  select_only_on_tag :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(select_q) && $past(rst_n) |-> $past(swap_tag))
  else $error("polynomial bank select changed without a tagged sample");

  swapped_marks_change :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 |-> swapped_q == $changed(
      select_q
  ));

  // SHADOW WRITES
  if (BANKS == 2) begin : g_two_banks
    read_follows_tag :
    assert property (@(posedge clk) disable iff (!rst_n) read_bank == (select_q ^ swap_tag));

    shadow_write_only :
    assert property (@(posedge clk) disable iff (!rst_n) write_q |-> write_bank != read_bank)
    else $error("polynomial write into the bank being read");
  end else begin : g_one_bank
    never_swaps :
    assert property (@(posedge clk) disable iff (!rst_n) !select_q && !swapped_q);
  end

  // LATENCY AND SIDEBAND
  sideband_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q > 8'(LAT_MPOLY) |-> out_side == history_q[LAT_MPOLY-1])
  else $error("polynomial sideband lost or latency changed");

  clip_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat |-> out_side.valid);

endmodule

bind hdp_mpoly_core hdp_mpoly_chk #(
    .BANKS(BANKS)
) u_mpoly_chk (
    .clk(clk),
    .rst_n(rst_n),
    .select_q(select_q),
    .read_bank(read_bank),
    .swap_tag(mag_out.side.swap_poly),
    .swapped_q(swapped_q),
    .write_q(write_q),
    .write_bank(write_bank),
    .in_side(in_side),
    .out_side(out_side),
    .out_sat(out_sat)
);
