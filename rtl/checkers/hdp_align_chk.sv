// Buffer ownership and stream handshake of hdp_align.
module hdp_align_chk
  import hdp_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_busy,
    input logic                        job_running,
    input logic                        job_done,
    input logic                        capmem_req,
    input logic                        buf_valid,
    input logic        [CHANNEL_W-1:0] buf_channel,
    input logic        [CHANNEL_W-1:0] job_channel,
    input logic                        stream_req,
    input logic                        stream_ready,
    input logic                        stream_valid,
    input logic                        stream_last,
    input logic                        weights_load,
    input logic signed [          9:0] fraction,
    input logic signed [          9:0] coarse,
    input logic signed [          9:0] centre,
    input logic        [          2:0] probe_round,
    input logic                        reading,
    input logic                        read_last,
    input logic                        gain_reads,
    input logic                        peak_reads,
    input logic                        final_probe,   // the weights of mu are loaded
    input logic                        abort
);

  logic streaming_q;

  always_ff @(posedge clk) begin
    if (!rst_n) streaming_q <= 1'b0;
    else if (stream_req && stream_ready) streaming_q <= 1'b1;
    else if (stream_valid && stream_last) streaming_q <= 1'b0;
  end

  // BUFFER OWNERSHIP
  job_reads_own_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_running && capmem_req |-> buf_valid && buf_channel == job_channel);

  reads_counted_busy :
  assert property (@(posedge clk) disable iff (!rst_n) capmem_req |-> job_busy);

  // STREAM
  stream_not_during_job :
  assert property (@(posedge clk) disable iff (!rst_n) stream_ready |-> !job_busy);

  stream_samples_requested :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid |-> streaming_q);

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !job_done);

  // FRACTION
  fraction_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      weights_load |-> fraction >= -10'sd160 && fraction <= 10'sd160);

  probe_centre_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      weights_load |-> centre >= -10'sd128 && centre <= 10'sd128);

  first_round_at_coarse :
  assert property (@(posedge clk) disable iff (!rst_n)
      weights_load && probe_round == 3'd0 |-> centre == coarse);

  probe_rounds_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) weights_load |-> probe_round <= 3'd4);

  // GAIN PASS READS
  // The peak window of the gain sums counts cycles, so the reads of a gain pass must not pause.
  gain_reads_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && gain_reads && !read_last && !abort |=> reading && gain_reads);

  peaks_only_in_final_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && peak_reads |-> gain_reads && final_probe);

  final_pass_leaves_out_peaks :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && gain_reads && final_probe |-> peak_reads);

endmodule

bind hdp_align hdp_align_chk u_align_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_busy(job.busy),
    .job_running(job_running),
    .job_done(job.done),
    .capmem_req(capmem.req),
    .buf_valid(capmem.buf_valid),
    .buf_channel(capmem.buf_channel),
    .job_channel(channel_q),
    .stream_req(stream.req),
    .stream_ready(stream.ready),
    .stream_valid(stream.valid),
    .stream_last(stream.last),
    .weights_load(state_q == AL_WEIGHTS && weight_step_q == 3'd0),
    .fraction(fraction_q),
    .coarse(coarse_q),
    .centre(centre_q),
    .probe_round(round_q),
    .reading(reading_q),
    .read_last(read_last),
    .gain_reads(gain_reads_q),
    .peak_reads(peak_reads_q),
    .final_probe(probe_q == PROBE_FINAL),
    .abort(job.abort && job_running)
);
