// Assertions on the input register, the sample counter and the commit tagger.
module hdp_ingress_chk
  import hdp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_axis_tready,
    input logic                           accept,
    input logic                           flush,
    input logic      [SAMPLE_INDEX_W-1:0] count_step,
    input logic      [SAMPLE_INDEX_W-1:0] count_start,
    input logic                           armed_q,
    input logic                           arm,
    input logic                           tag_issued_q,
    input logic      [SAMPLE_INDEX_W-1:0] count_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input hdp_side_t                      out_side        // tdd is not checked here
    /* verilator lint_on UNUSEDSIGNAL */
);

  // READY
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("ingress ready while in reset");

  ready_high_out_of_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_axis_tready);

  // SIDEBAND
  valid_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> out_side.valid == $past(
      accept && !flush
  ));

  count_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && !flush
  ) |-> count_q == $past(
      count_q
  ) + ($past(
      accept
  ) ? $past(
      count_step
  ) : '0));

  // FLUSH
  flush_restarts_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && flush
  ) |-> count_q == $past(
      count_start
  ) && !armed_q && out_side == '0 && !tag_issued_q);

  // TAGGER
  tag_needs_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_side.swap_lut || out_side.swap_poly) |-> tag_issued_q);

  // The attempt starts a cycle ahead, so that reset, which disables every attempt in flight, holds
  // the check off until $past no longer reaches before it.
  tag_from_armed :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 tag_issued_q |-> $past(armed_q));

  one_tag_per_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 tag_issued_q && !$past(arm) |-> !armed_q);

endmodule

bind hdp_ingress hdp_ingress_chk u_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .accept(accept),
    .flush(flush),
    .count_step(count_step),
    .count_start(count_start),
    .armed_q(armed_q),
    .arm(arm),
    .tag_issued_q(tag_issued_q),
    .count_q(count_q),
    .out_side(out.side)
);
