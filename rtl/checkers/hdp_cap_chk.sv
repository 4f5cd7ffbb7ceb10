// Observation grant, capture writes and window handshake of hdp_cap.
module hdp_cap_chk
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CHANNELS-1:0] grant,
    input logic                    capturing,
    input logic                    obs_write,
    input logic                    ref_write,
    input logic                    obs_write_odd,
    input logic                    wide,
    input logic                    obs_swap,
    input logic [   CHANNEL_W-1:0] orx_sel,
    input logic                    orx_en,
    input logic                    orx_wide,
    input logic                    obs_tvalid,
    input logic [   CHANNEL_W-1:0] obs_tdest,
    input logic [   CHANNEL_W-1:0] buf_channel,
    input logic                    buf_valid,
    input logic                    capmem_req,
    input logic                    win_req,
    input logic                    win_ack,
    input logic                    win_err,
    input logic [            31:0] win_rdata,
    input logic                    obs_tready
);

  logic tag_granted;
  logic capturing_q;
  logic [CHANNEL_W-1:0] orx_sel_q;
  logic orx_wide_q;

  always_ff @(posedge clk) begin
    capturing_q <= capturing;
    orx_sel_q   <= orx_sel;
    orx_wide_q  <= orx_wide;
  end

  always_comb begin
    tag_granted = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (obs_tdest == CHANNEL_W'(ch) && grant[ch]) tag_granted = 1'b1;
    end
  end

  // GRANT
  grant_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  obs_write_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_write |-> obs_tvalid && obs_tdest == buf_channel && tag_granted);

  ref_write_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ref_write |-> |grant);

  obs_odd_write_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_write_odd |-> obs_tvalid && obs_tdest == buf_channel && tag_granted);

  // RECEIVER SWITCH
  // The attempt starts a cycle ahead, so that reset, which disables every attempt in flight, holds
  // the check off until the registers above no longer hold a cycle before it.
  switch_held_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 capturing && capturing_q |-> orx_sel == orx_sel_q && orx_wide == orx_wide_q);

  switch_on_captured_channel :
  assert property (@(posedge clk) disable iff (!rst_n) capturing |-> orx_sel == buf_channel);

  switch_matches_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_write || obs_write || obs_write_odd |->
      orx_en && orx_sel == buf_channel && orx_wide == wide);

  // WIDE BEATS
  wide_capture_on_even_lane :
  assert property (@(posedge clk) disable iff (!rst_n) ref_write && wide |-> !buf_channel[0]);

  odd_write_only_wide :
  assert property (@(posedge clk) disable iff (!rst_n) obs_write_odd |-> wide);

  swap_only_wide :
  assert property (@(posedge clk) disable iff (!rst_n) obs_swap |-> wide);

  buffer_invalid_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) capturing |-> !buf_valid);

  // SHARED PORT
  no_read_during_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capturing |-> !capmem_req);

  // WINDOW
  window_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) win_ack |-> win_req);

  window_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) win_ack && win_err |-> win_rdata == '0);

  // READY
  not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !obs_tready);

  ready_out_of_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> obs_tready);

endmodule

bind hdp_cap hdp_cap_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .capturing(capturing),
    .obs_write(obs_write),
    .ref_write(ref_write),
    .obs_write_odd(obs_write_odd),
    .wide(capture_wide),
    .obs_swap(obs_swap),
    .orx_sel(orx_sel),
    .orx_en(orx_en),
    .orx_wide(orx_wide),
    .obs_tvalid(s_axis_obs_tvalid),
    .obs_tdest(s_axis_obs_tdest),
    .buf_channel(capmem.buf_channel),
    .buf_valid(capmem.buf_valid),
    .capmem_req(capmem.req),
    .win_req(win.req),
    .win_ack(win.ack),
    .win_err(win.err),
    .win_rdata(win.rdata),
    .obs_tready(s_axis_obs_tready)
);
