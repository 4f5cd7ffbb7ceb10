// Stream request and pass handshakes of hdp_corr.
module hdp_corr_chk
  import hdp_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  stream_req,
    input logic                  stream_ready,
    input logic [CAP_ADDR_W-1:0] stream_start,
    input logic [ CAP_LEN_W-1:0] stream_count,
    input logic                  pass_req,
    input logic                  pass_ready,
    input logic [ CAP_LEN_W-1:0] pass_count,
    input logic                  pass_done,
    input logic                  stream_valid,
    input logic                  stream_last,
    input logic                  stream_sample,
    input logic [ CAP_LEN_W-1:0] remaining
);

  logic [1:0] in_flight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) in_flight_q <= '0;
    else in_flight_q <= in_flight_q + 2'(pass_req && pass_ready) - 2'(pass_done);
  end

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

  // PASSES
  pass_request_held :
  assume property (@(posedge clk) disable iff (!rst_n) pass_req && !pass_ready |=> pass_req);

  pass_request_stable :
  assume property (@(posedge clk) disable iff (!rst_n) pass_req && !pass_ready |=> $stable(
      pass_count
  ));

  done_follows_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> in_flight_q != '0);

  at_most_two_passes :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= 2'd2);

  pass_cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) pass_done && in_flight_q == 2'd2);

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
    .pass_count(pass.count),
    .pass_done(pass.done),
    .stream_valid(stream.valid),
    .stream_last(stream.last),
    .stream_sample(stream_sample),
    .remaining(remaining_q)
);
