// Exclusive observation grant of the capture controller, for the model checker.
module obs_grant_top
  import hdp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_req,
    input logic [CHANNEL_W-1:0] job_channel,
    input logic [CAP_LEN_W-1:0] job_len,
    input logic job_trig,
    input logic job_abort,
    input logic [1:0][15:0] loop_delay,
    input logic [1:0][15:0] settle,
    input logic [31:0] wait_timeout,
    input logic [1:0] chan_wide,
    input logic [1:0] flush,
    input logic [1:0] tap_tdd,
    input logic [1:0] plim_trip,
    input logic [CHANNEL_W-1:0] obs_tdest,
    input logic obs_tvalid
);

  localparam int unsigned CHANNELS = 2;

  logic job_ready;
  logic job_done;
  hdp_status_e job_status;
  logic job_busy;
  logic [CHANNEL_W-1:0] orx_sel;
  logic orx_en;
  logic orx_wide;
  logic [CHANNELS-1:0] grant;
  logic ref_write;
  logic [CAP_ADDR_W-1:0] ref_addr;
  logic obs_write;
  logic [CAP_ADDR_W-1:0] obs_addr;
  logic obs_write_odd;
  logic [CAP_ADDR_W-1:0] obs_odd_addr;
  logic wide;
  logic obs_swap;
  logic buf_valid;
  logic [CHANNEL_W-1:0] buf_channel;
  logic [CAP_LEN_W-1:0] buf_len;
  logic [7:0] buf_seq;
  logic in_reset;

  hdp_cap_ctrl #(
      .NUM_CHANNELS(CHANNELS),
      .WIDE_MODE(1)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .job_req(job_req),
      .job_channel(job_channel),
      .job_len(job_len),
      .job_trig(hdp_trig_e'(job_trig)),
      .job_abort(job_abort),
      .job_ready(job_ready),
      .job_done(job_done),
      .job_status(job_status),
      .job_busy(job_busy),
      .loop_delay(loop_delay),
      .settle(settle),
      .wait_timeout(wait_timeout),
      .chan_wide(chan_wide),
      .flush(flush),
      .tap_tdd(tap_tdd),
      .plim_trip(plim_trip),
      .obs_tdest(obs_tdest),
      .obs_tvalid(obs_tvalid),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .grant(grant),
      .ref_write(ref_write),
      .ref_addr(ref_addr),
      .obs_write(obs_write),
      .obs_addr(obs_addr),
      .obs_write_odd(obs_write_odd),
      .obs_odd_addr(obs_odd_addr),
      .wide(wide),
      .obs_swap(obs_swap),
      .buf_valid(buf_valid),
      .buf_channel(buf_channel),
      .buf_len(buf_len),
      .buf_seq(buf_seq)
  );

  // ENVIRONMENT
  // The sequencer sends only channels of the build and short captures keep the proof small. The
  // two channels form one pair, and a command for the odd lane of a wide pair never reaches here.
  initial in_reset = 1'b1;
  always_ff @(posedge clk) in_reset <= 1'b0;

  assume property (@(posedge clk) !in_reset || !rst_n);
  assume property (@(posedge clk) job_channel < CHANNEL_W'(CHANNELS));
  assume property (@(posedge clk) job_len < CAP_LEN_W'(8));
  assume property (@(posedge clk) loop_delay[0] < 16'd4 && loop_delay[1] < 16'd4);
  assume property (@(posedge clk) chan_wide[0] == chan_wide[1] && flush[0] == flush[1]);
  assume property (@(posedge clk) !job_req || !chan_wide[1] || job_channel == '0);

  // PROPERTIES
  assert property (@(posedge clk) in_reset || (grant & (grant - 1'b1)) == '0);
  assert property (@(posedge clk) in_reset || !obs_write ||
      (obs_tvalid && obs_tdest == buf_channel && grant[obs_tdest[0]] && obs_tdest < CHANNEL_W'(CHANNELS)));
  assert property (@(posedge clk) in_reset || !ref_write || grant != '0);
  assert property (@(posedge clk) in_reset || !job_busy || !buf_valid);
  assert property (@(posedge clk) in_reset || !job_busy || orx_sel == buf_channel);
  assert property (@(posedge clk) in_reset || !obs_write_odd ||
      (wide && obs_tvalid && obs_tdest == buf_channel && grant[obs_tdest[0]] && obs_tdest < CHANNEL_W'(CHANNELS)));
  assert property (@(posedge clk) in_reset || !(ref_write || obs_write || obs_write_odd) ||
      (orx_en && orx_sel == buf_channel && orx_wide == wide));
  assert property (@(posedge clk) in_reset || !(ref_write && wide) || buf_channel == '0);

endmodule
