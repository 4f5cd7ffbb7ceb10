// Flag pipeline and peak window of the gain sums in hdp_align_stream.
module hdp_align_stream_chk
  import hdp_pkg::*;
#(
    parameter int unsigned VALUE_W = 18,
    parameter int unsigned LATE = 3
) (
    input logic clk,
    input logic rst_n,
    input logic gain_sample,  // a gain-pass sample leaves the filter
    input logic gain_last,  // the last sample of a gain pass leaves the filter
    input logic peak_sample,  // a sample of the final gain pass leaves the filter
    input logic [2*VALUE_W-1:0] x_al,  // its x_al, {q, i}
    input logic [SAMPLE_W-1:0] ep_peak,
    input logic sum_step,
    input logic sum_last,
    input logic pair_step,
    input logic pair_last,
    input logic late_step,  // C and E step
    input logic late_first,
    input logic late_last,
    input logic drop,
    input logic signed [45:0] sum_c_re,
    input logic signed [45:0] sum_c_im,
    input logic [39:0] sum_e,
    input logic sums_valid
);

  localparam int unsigned PEAK_REACH = 2;
  localparam int unsigned WINDOW = 2 * PEAK_REACH + 1;
  localparam int unsigned DROP_AGE = LATE + PEAK_REACH;  // filter exit of n to its C and E step

  logic signed [VALUE_W-1:0] x_i;
  logic signed [VALUE_W-1:0] x_q;
  logic [63:0] energy;
  logic peak;
  logic [DROP_AGE+PEAK_REACH-1:0] peak_q;  // peak by age, newest in bit 0

  assign x_i = x_al[VALUE_W-1:0];
  assign x_q = x_al[2*VALUE_W-1:VALUE_W];
  assign energy = 64'(longint'(x_i) * longint'(x_i)) + 64'(longint'(x_q) * longint'(x_q));
  assign peak = peak_sample && (ep_peak < 16'h8000) && (energy > 64'(ep_peak) * 64'(ep_peak));

  always_ff @(posedge clk) begin
    if (!rst_n) peak_q <= '0;
    else peak_q <= {peak_q[DROP_AGE+PEAK_REACH-2:0], peak};
  end

  // STEPS FOLLOW GAIN SAMPLES
  // The sums are not reset, so a step without a gain sample would add stale products.
  sum_step_on_gain_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sum_step == $past(rst_n && gain_sample))
  else $error("gain sum stepped without a gain-pass sample");

  pair_step_follows_sum_step :
  assert property (@(posedge clk) disable iff (!rst_n) pair_step == $past(rst_n && sum_step))
  else $error("pair sum stepped out of turn");

  // The attempt starts LATE - 1 cycles ahead, so that reset, which disables every attempt in
  // flight, holds the check off until $past no longer reaches a cycle before it.
  late_step_follows_pair_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##(LATE - 1) (late_step == $past(rst_n && pair_step, LATE)))
  else $error("C and E stepped out of turn");

  // LAST SAMPLE AND RESULT
  sum_last_on_last_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sum_last == $past(rst_n && gain_last));

  late_last_follows_pair_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##(LATE - 1) (late_last == $past(rst_n && pair_last, LATE)));

  sums_valid_after_last_step :
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid == $past(rst_n && late_last))
  else $error("gain sums marked valid out of turn");

  // PEAK WINDOW
  // The window counts cycles, so a pass must arrive back to back (asserted on the reads in
  // hdp_align_chk) and start well clear of the samples of any earlier pass.
  passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##4 (gain_sample && !$past(gain_sample)) |->
      !$past(gain_sample, 2) && !$past(gain_sample, 3) && !$past(gain_sample, 4));

  drop_matches_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop == |peak_q[DROP_AGE+PEAK_REACH-1 -: WINDOW])
  else $error("peak verdict differs from the window of x_al");

  dropped_first_sample_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_step && late_first && drop |=> sum_c_re == '0 && sum_c_im == '0 && sum_e == '0);

  dropped_sample_adds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) late_step && !late_first && drop |=> $stable(
      sum_c_re
  ) && $stable(
      sum_c_im
  ) && $stable(
      sum_e
  ));

  gain_cover_drop :
  cover property (@(posedge clk) disable iff (!rst_n) late_step && drop);

  gain_cover_first_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) late_step && late_first && drop);

endmodule

bind hdp_align_stream hdp_align_stream_chk #(
    .VALUE_W(VALUE_W),
    .LATE(LATE)
) u_align_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gain_sample(output_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1]),
    .gain_last(last_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1]),
    .peak_sample(output_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1] && peaks_q[LAT_FILTER-1]),
    .x_al(out_x),
    .ep_peak(ep_peak),
    .sum_step(sum_step_q),
    .sum_last(sum_last_q),
    .pair_step(pair_step_q),
    .pair_last(pair_last_q),
    .late_step(late_step_q[LATE-1]),
    .late_first(late_first_q[LATE-1]),
    .late_last(late_last_q[LATE-1]),
    .drop(drop),
    .sum_c_re(sum_c_re),
    .sum_c_im(sum_c_im),
    .sum_e(sum_e),
    .sums_valid(sums_valid)
);
