// Flat-port harness around the capture unit of a wide-capable build.
module hdp_cap_tb
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CROSS_TERMS  = 2,
    parameter int unsigned WIDE_MODE    = 1
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input logic [            31:0]       wait_timeout,
    input logic [NUM_CHANNELS-1:0][15:0] loop_delay,
    input logic [NUM_CHANNELS-1:0][15:0] settle,
    input logic [NUM_CHANNELS-1:0]       chan_wide,
    input logic [NUM_CHANNELS-1:0]       flush,

    // capture job
    input  logic                 cap_req,
    output logic                 cap_ready,
    input  logic [CHANNEL_W-1:0] cap_channel,
    input  logic [CAP_LEN_W-1:0] cap_len,
    input  logic                 cap_trig,
    input  logic                 cap_abort,
    output logic                 cap_done,
    output logic [          3:0] cap_status,
    output logic                 cap_busy,
    input  logic                 buffer_in_use,

    // reference taps and observation input
    input  logic [         NUM_CHANNELS-1:0][CAP_WORD_W-1:0] tap_data,
    input  logic [         NUM_CHANNELS-1:0]                 tap_tdd,
    input  logic [         NUM_CHANNELS-1:0]                 plim_trip,
    input  logic [(1+WIDE_MODE)*2*OBS_W-1:0]                 s_axis_obs_tdata,
    input  logic [            CHANNEL_W-1:0]                 s_axis_obs_tdest,
    input  logic                                             s_axis_obs_tvalid,
    output logic                                             s_axis_obs_tready,
    output logic [            CHANNEL_W-1:0]                 orx_sel,
    output logic                                             orx_en,
    output logic                                             orx_wide,

    // alignment read port
    input  logic                  mem_req,
    input  logic [CAP_ADDR_W-1:0] mem_ref_addr,
    input  logic [CAP_ADDR_W-1:0] mem_obs_addr,
    output logic                  mem_rvalid,
    output logic [CAP_WORD_W-1:0] mem_ref_data,
    output logic [CAP_WORD_W-1:0] mem_obs_data,
    output logic                  buf_valid,
    output logic [ CHANNEL_W-1:0] buf_channel,
    output logic [ CAP_LEN_W-1:0] buf_len,

    // register window
    input  logic                win_req,
    input  logic [CAP_ADDR_W:0] win_addr,
    output logic                win_ack,
    output logic [        31:0] win_rdata,
    output logic                win_err
);

  hdp_cfg_if #(.NUM_CHANNELS(NUM_CHANNELS)) cfg ();
  hdp_tap_if #(.NUM_CHANNELS(NUM_CHANNELS)) tap ();
  hdp_win_if #(.ADDR_W(CAP_ADDR_W + 1)) win ();
  hdp_job_if cap_job ();
  hdp_capmem_if capmem ();

  // CONFIGURATION
  always_comb begin
    cfg.glob = '0;
    cfg.glob.wait_timeout = wait_timeout;
    cfg.chan = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cfg.chan[ch].loop_delay = loop_delay[ch];
      cfg.chan[ch].settle = settle[ch];
    end
  end
  assign cfg.wide  = chan_wide;
  assign cfg.flush = flush;

  // JOB
  always_comb begin
    cap_job.req = cap_req;
    cap_job.job = '0;
    cap_job.job.kind = JOB_CAPTURE;
    cap_job.job.channel = cap_channel;
    cap_job.job.len = cap_len;
    cap_job.job.trig = hdp_trig_e'(cap_trig);
    cap_job.abort = cap_abort;
    cap_job.verify = 1'b0;
    cap_job.ep_base = '0;
    cap_job.ep_prev = '0;
    cap_job.ep_prev_valid = 1'b0;
  end

  assign cap_ready  = cap_job.ready;
  assign cap_done   = cap_job.done;
  assign cap_status = cap_job.status;
  assign cap_busy   = cap_job.busy;

  // TAPS, PORT AND WINDOW
  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tap.data[ch] = hdp_iq_t'(tap_data[ch]);
      tap.side[ch] = '{valid: 1'b1, tdd: tap_tdd[ch], swap_lut: 1'b0, swap_poly: 1'b0};
    end
  end

  assign capmem.req = mem_req;
  assign capmem.ref_addr = mem_ref_addr;
  assign capmem.obs_addr = mem_obs_addr;
  assign mem_rvalid = capmem.rvalid;
  assign mem_ref_data = capmem.ref_data;
  assign mem_obs_data = capmem.obs_data;
  assign buf_valid = capmem.buf_valid;
  assign buf_channel = capmem.buf_channel;
  assign buf_len = capmem.buf_len;

  assign win.req = win_req;
  assign win.addr = win_addr;
  assign win_ack = win.ack;
  assign win_rdata = win.rdata;
  assign win_err = win.err;

  // UNIT
  hdp_cap #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CROSS_TERMS (CROSS_TERMS),
      .WIDE_MODE   (WIDE_MODE)
  ) u_cap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .job(cap_job.engine),
      .tap(tap.dst),
      .plim_trip(plim_trip),
      .buffer_in_use(buffer_in_use),
      .s_axis_obs_tdata(s_axis_obs_tdata),
      .s_axis_obs_tdest(s_axis_obs_tdest),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .capmem(capmem.slave),
      .win(win.slave)
  );

endmodule
