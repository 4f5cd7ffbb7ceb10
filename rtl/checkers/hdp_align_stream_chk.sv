// Flag pipeline of the gain sums in hdp_align_stream.
module hdp_align_stream_chk (
    input logic clk,
    input logic rst_n,
    input logic gain_sample,  // a gain-pass sample leaves the filter
    input logic gain_last,    // the last sample of a gain pass leaves the filter
    input logic sum_step,
    input logic sum_last,
    input logic pair_step,
    input logic pair_last,
    input logic sums_valid
);

  // STEPS FOLLOW GAIN SAMPLES
  // The sums are not reset, so a step without a gain sample would add stale products.
  sum_step_on_gain_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sum_step == $past(rst_n && gain_sample))
  else $error("gain sum stepped without a gain-pass sample");

  pair_step_follows_sum_step :
  assert property (@(posedge clk) disable iff (!rst_n) pair_step == $past(rst_n && sum_step))
  else $error("pair sum stepped out of turn");

  // LAST SAMPLE AND RESULT
  sum_last_on_last_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sum_last == $past(rst_n && gain_last));

  sums_valid_after_last_pair :
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid == $past(rst_n && pair_last))
  else $error("gain sums marked valid out of turn");

endmodule

bind hdp_align_stream hdp_align_stream_chk u_align_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gain_sample(output_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1]),
    .gain_last(last_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1]),
    .sum_step(sum_step_q),
    .sum_last(sum_last_q),
    .pair_step(pair_step_q),
    .pair_last(pair_last_q),
    .sums_valid(sums_valid)
);
