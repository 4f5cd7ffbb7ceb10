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
    input logic        [    CAP_LEN_W-1:0] stream_extra,       // warm-up and lead of a pass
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
    input logic        [    CAP_LEN_W-1:0] remaining,
    input logic                            corr_sample,
    input logic        [     SAMPLE_W-1:0] ep_peak,
    input logic                            counted,            // a summed sample in flags_q
    input logic        [2*LMS_VALUE_W-1:0] counted_x,          // its x_al, {q, i}
    input logic                            drop,               // window verdict, DROP_DELAY later
    input logic                            basis_drop,
    input logic        [   CORR_LANES-1:0] lane_add,           // term stage adds to the sum
    input logic        [   CORR_LANES-1:0] lane_ep,
    input logic        [   CORR_LANES-1:0] lane_term_zero
);

  localparam int unsigned PUSH_LATENCY = 1 + LAT_MAG;
  localparam int unsigned PEAK_REACH = 2;
  localparam int unsigned WINDOW = 2 * PEAK_REACH + 1;
  localparam int unsigned DROP_DELAY = 3 + PEAK_REACH + 1;
  localparam int unsigned LANE_TERM_DELAY = 3;  // lane input to term register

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

  // EP PEAKS
  logic signed [LMS_VALUE_W-1:0] counted_i;
  logic signed [LMS_VALUE_W-1:0] counted_q;
  logic [63:0] energy;
  logic peak;
  logic [DROP_DELAY+PEAK_REACH-1:0] peak_q;  // peak by age, newest in bit 0
  logic [LANE_TERM_DELAY-1:0] basis_drop_q;
  logic lane_drop;

  assign counted_i = counted_x[LMS_VALUE_W-1:0];
  assign counted_q = counted_x[2*LMS_VALUE_W-1:LMS_VALUE_W];
  assign energy = 64'(longint'(counted_i) * longint'(counted_i)) +
      64'(longint'(counted_q) * longint'(counted_q));
  assign peak = counted && (ep_peak < 16'h8000) && (energy > 64'(ep_peak) * 64'(ep_peak));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_q <= '0;
      basis_drop_q <= '0;
    end else begin
      peak_q <= {peak_q[DROP_DELAY+PEAK_REACH-2:0], peak};
      basis_drop_q <= {basis_drop_q[LANE_TERM_DELAY-2:0], basis_drop};
    end
  end

  assign lane_drop = basis_drop_q[LANE_TERM_DELAY-1];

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
  // A correlation pass streams its count plus the warm-up of the taps and, with cross terms, the
  // three lags and the lead.
  correlation_stream_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !pass_lms |=> stream_count == $past(pass_count) + stream_extra);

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

  // Each look-back starts its attempt as many cycles ahead as it reaches, so that reset, which
  // disables every attempt in flight, holds the check off until $past no longer reaches before it.
  push_only_for_lms_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##PUSH_LATENCY pass_sample_valid |-> $past(lms_sample, PUSH_LATENCY));

  push_in_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) ##PUSH_LATENCY pass_sample_valid |->
      {pass_sample_x_q, pass_sample_x_i} == $past(stream_x, PUSH_LATENCY));

  push_inside_lms_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_sample_valid |-> in_flight_q != '0 && lms_kind_q[0]);

  done_after_last_push :
  assert property (@(posedge clk) disable iff (!rst_n) last_push |=> pass_done && lms_done);

  lms_done_only_after_last_push :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 lms_done |-> $past(last_push));

  // EP WINDOW
  // The design runs its window in cycles, which is the window in samples only while a pass streams
  // without gaps and the next pass starts well after it.
  corr_samples_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) corr_sample && !stream_end |=> corr_sample);

  passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_sample && stream_end |=> !stream_valid [* 2 * PEAK_REACH]);

  drop_matches_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop == |peak_q[DROP_DELAY+PEAK_REACH-1 -: WINDOW]);

  for (genvar lane = 0; lane < CORR_LANES; lane++) begin : g_lane
    dropped_sample_adds_nothing :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_add[lane] && lane_ep[lane] && lane_drop |-> lane_term_zero[lane]);
  end

  ep_cover_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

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
    .stream_extra(CAP_LEN_W'(WARM + LEAD)),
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
    .remaining(remaining_q),
    .corr_sample(corr_sample),
    .ep_peak(cfg.glob.ep_peak),
    .counted(flags_q[F_VALID] && flags_q[F_ACCUMULATE]),
    .counted_x(x_q),
    .drop(drop_q),
    .basis_drop(basis_drop),
    .lane_add({
      g_lane[3].u_lane.accumulate_q[2],
      g_lane[2].u_lane.accumulate_q[2],
      g_lane[1].u_lane.accumulate_q[2],
      g_lane[0].u_lane.accumulate_q[2]
    }),
    .lane_ep({
      g_lane[3].u_lane.op_q[2] == g_lane[3].u_lane.OP_EP,
      g_lane[2].u_lane.op_q[2] == g_lane[2].u_lane.OP_EP,
      g_lane[1].u_lane.op_q[2] == g_lane[1].u_lane.OP_EP,
      g_lane[0].u_lane.op_q[2] == g_lane[0].u_lane.OP_EP
    }),
    .lane_term_zero({
      g_lane[3].u_lane.term_re_q == '0 && g_lane[3].u_lane.term_im_q == '0,
      g_lane[2].u_lane.term_re_q == '0 && g_lane[2].u_lane.term_im_q == '0,
      g_lane[1].u_lane.term_re_q == '0 && g_lane[1].u_lane.term_im_q == '0,
      g_lane[0].u_lane.term_re_q == '0 && g_lane[0].u_lane.term_im_q == '0
    })
);
