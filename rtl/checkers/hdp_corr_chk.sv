// Stream request, pass handshakes and LMS pushes of hdp_corr.
module hdp_corr_chk
  import hdp_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            stream_req,
    input logic                            stream_ready,
    input logic        [   CAP_ADDR_W-1:0] stream_start,
    input logic        [    CAP_LEN_W-1:0] stream_count,
    input logic                            pass_req,
    input logic                            pass_ready,
    input logic                            pass_lms,
    input logic        [    CAP_LEN_W-1:0] pass_first,
    input logic        [    CAP_LEN_W-1:0] pass_count,
    input logic                            pass_done,
    input hdp_cfloat_t [   CORR_LANES-1:0] pass_result,
    input logic                            pass_sample_valid,
    input logic        [  LMS_VALUE_W-1:0] pass_sample_x_i,
    input logic        [  LMS_VALUE_W-1:0] pass_sample_x_q,
    input logic                            stream_valid,
    input logic                            stream_last,
    input logic        [2*LMS_VALUE_W-1:0] stream_x,           // {q, i}
    input logic                            stream_sample,
    input logic                            stream_end,
    input logic                            lms_sample,
    input logic                            lms_done,
    input logic                            corr_done,
    input logic        [    CAP_LEN_W-1:0] remaining
);

  localparam int unsigned PUSH_LATENCY = 1 + LAT_MAG;

  logic accept;
  logic [1:0] in_flight_q;
  logic [1:0] lms_kind_q;  // per pass in flight, oldest in bit 0: an LMS pass
  logic [1:0] in_flight_next;
  logic [1:0] lms_kind_next;
  logic lms_stream_q;
  logic [CAP_LEN_W-1:0] lms_count_q;
  logic [CAP_LEN_W-1:0] lms_seen_q;
  logic [PUSH_LATENCY-1:0] end_q;  // the stream sample that ended an LMS pass, by age
  logic last_push;

  assign accept = pass_req && pass_ready;

  // PASSES IN FLIGHT
  always_comb begin
    in_flight_next = in_flight_q;
    lms_kind_next  = lms_kind_q;
    if (pass_done && in_flight_next != '0) begin
      in_flight_next = in_flight_next - 1'b1;
      lms_kind_next  = {1'b0, lms_kind_next[1]};
    end
    if (accept) begin
      if (in_flight_next < 2'd2) lms_kind_next[in_flight_next[0]] = pass_lms;
      if (in_flight_next != 2'd3) in_flight_next = in_flight_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      lms_kind_q  <= '0;
    end else begin
      in_flight_q <= in_flight_next;
      lms_kind_q  <= lms_kind_next;
    end
  end

  // LMS SAMPLES ON THE STREAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lms_stream_q <= 1'b0;
      lms_count_q  <= '0;
      lms_seen_q   <= '0;
    end else begin
      if (accept) begin
        lms_stream_q <= pass_lms;
        lms_count_q  <= pass_count;
        lms_seen_q   <= '0;
      end else if (lms_sample) begin
        lms_seen_q <= lms_seen_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) end_q <= '0;
    else end_q <= {end_q[PUSH_LATENCY-2:0], lms_sample && stream_end};
  end

  assign last_push = pass_sample_valid && end_q[PUSH_LATENCY-1];

  // STREAM REQUEST
  stream_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) stream_req && !stream_ready |=> stream_req);

  stream_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stream_req && !stream_ready |=> $stable(
      stream_start
  ) && $stable(
      stream_count
  ));

  // STREAM LENGTH
  last_on_final_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_sample |-> stream_last == (remaining == CAP_LEN_W'(1)));

  samples_only_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid |-> stream_sample);

  lms_samples_only_in_lms_pass :
  assert property (@(posedge clk) disable iff (!rst_n) lms_sample |-> lms_stream_q);

  lms_sample_per_requested_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      lms_sample && stream_end |-> lms_seen_q + 1'b1 == lms_count_q);

  // PASSES
  pass_request_held :
  assume property (@(posedge clk) disable iff (!rst_n) pass_req && !pass_ready |=> pass_req);

  pass_request_stable :
  assume property (@(posedge clk) disable iff (!rst_n) pass_req && !pass_ready |=> $stable(
      pass_count
  ) && $stable(
      pass_lms
  ) && $stable(
      pass_first
  ));

  lms_pass_not_empty :
  assume property (@(posedge clk) disable iff (!rst_n) pass_req && pass_lms |-> pass_count != '0);

  done_follows_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> in_flight_q != '0);

  at_most_two_passes :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= 2'd2);

  // The correlation and LMS paths have different latencies, so their dones are checked against
  // the order in which the passes were accepted.
  done_in_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> lms_done == lms_kind_q[0]);

  one_done_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(lms_done && corr_done));

  lms_result_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lms_done |-> pass_result == '0);

  // LMS PUSHES
  push_per_lms_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      lms_sample |-> ##PUSH_LATENCY pass_sample_valid);

  push_only_for_lms_sample :
  assert property (@(posedge clk) disable iff (!rst_n) pass_sample_valid |-> $past(
      lms_sample, PUSH_LATENCY
  ));

  push_in_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) pass_sample_valid |->
      {pass_sample_x_q, pass_sample_x_i} == $past(
      stream_x, PUSH_LATENCY
  ));

  push_inside_lms_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_sample_valid |-> in_flight_q != '0 && lms_kind_q[0]);

  done_after_last_push :
  assert property (@(posedge clk) disable iff (!rst_n) last_push |=> pass_done && lms_done);

  lms_done_only_after_last_push :
  assert property (@(posedge clk) disable iff (!rst_n) lms_done |-> $past(last_push));

  pass_cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) pass_done && in_flight_q == 2'd2);

  lms_cover_two_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) in_flight_q == 2'd2 && lms_kind_q == 2'b11);

endmodule

bind hdp_corr hdp_corr_chk u_corr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stream_req(stream.req),
    .stream_ready(stream.ready),
    .stream_start(stream.start),
    .stream_count(stream.count),
    .pass_req(pass.req),
    .pass_ready(pass.ready),
    .pass_lms(pass.lms),
    .pass_first(pass.first),
    .pass_count(pass.count),
    .pass_done(pass.done),
    .pass_result(pass.result),
    .pass_sample_valid(pass.sample_valid),
    .pass_sample_x_i(pass.sample.x_i),
    .pass_sample_x_q(pass.sample.x_q),
    .stream_valid(stream.valid),
    .stream_last(stream.last),
    .stream_x(stream.x_al),
    .stream_sample(stream_sample),
    .stream_end(stream_end),
    .lms_sample(lms_sample),
    .lms_done(lms_done_q),
    .corr_done(corr_done),
    .remaining(remaining_q)
);
