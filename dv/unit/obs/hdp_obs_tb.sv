// Flat-port harness around the capture, alignment and correlation units.
module hdp_obs_tb
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned POLY_ORDER   = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES    = 32,
    parameter int unsigned CROSS_TERMS  = 0
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input logic [CAP_ADDR_W:0] align_corr_len,
    input logic [FP_W-1:0] align_min_peak,
    input logic [31:0] wait_timeout,
    input logic [SAMPLE_W-1:0] ep_peak,
    input logic [NUM_CHANNELS-1:0][15:0] loop_delay,
    input logic [NUM_CHANNELS-1:0][15:0] settle,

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

    // alignment job
    input  logic                 align_req,
    output logic                 align_ready,
    input  logic [CHANNEL_W-1:0] align_channel,
    input  logic [          6:0] align_win,
    input  logic                 align_abort,
    output logic                 align_done,
    output logic [          3:0] align_status,
    output logic                 align_busy,
    input  logic                 solve_busy,

    // reference taps and observation input
    input  logic [NUM_CHANNELS-1:0][CAP_WORD_W-1:0] tap_data,
    input  logic [NUM_CHANNELS-1:0]                 tap_valid,
    input  logic [NUM_CHANNELS-1:0]                 tap_tdd,
    input  logic [NUM_CHANNELS-1:0]                 plim_trip,
    input  logic [     2*OBS_W-1:0]                 s_axis_obs_tdata,
    input  logic [   CHANNEL_W-1:0]                 s_axis_obs_tdest,
    input  logic                                    s_axis_obs_tvalid,
    output logic                                    s_axis_obs_tready,
    output logic [   CHANNEL_W-1:0]                 orx_sel,
    output logic                                    orx_en,

    // register window
    input  logic                win_req,
    input  logic [CAP_ADDR_W:0] win_addr,
    output logic                win_ack,
    output logic [        31:0] win_rdata,
    output logic                win_err,

    // replica table writes
    input logic                tbl_valid,
    input logic [         1:0] tbl_tap,
    input logic                tbl_cross,  // tbl_tap names a cross term
    input logic [  NODE_W-1:0] tbl_node,
    input logic [2*COEF_W-1:0] tbl_data,

    // correlation passes
    input  logic                         pass_req,
    output logic                         pass_ready,
    input  logic                         pass_basis_on_x,
    input  logic                         pass_lms,
    input  logic [  CAP_LEN_W-1:0]       pass_first,
    input  logic [  CAP_LEN_W-1:0]       pass_count,
    input  logic [ CORR_LANES-1:0][2+2*COEF_INDEX_W-1:0] pass_lane,  // {op, a, b} per lane
    input  logic [               31:0] pass_pairing,  // PAIRING register format
    output logic                         pass_done,
    output logic [ CORR_LANES-1:0][63:0] pass_result,        // {im, re} per lane
    output logic                         pass_sample_valid,
    output logic [LMS_VALUE_W-1:0]       pass_sample_x_i,
    output logic [LMS_VALUE_W-1:0]       pass_sample_x_q,
    output logic [LMS_ERROR_W-1:0]       pass_sample_e_i,
    output logic [LMS_ERROR_W-1:0]       pass_sample_e_q,
    output logic [     NODE_W-1:0]       pass_sample_node,
    output logic [       FRAC_W:0]       pass_sample_frac,

    // aligned stream, monitored
    output logic        stream_valid,
    output logic        stream_last,
    output logic [35:0] stream_x,
    output logic [35:0] stream_r,
    output logic [35:0] stream_y
);

  hdp_cfg_if #(.NUM_CHANNELS(NUM_CHANNELS)) cfg ();
  hdp_tap_if #(.NUM_CHANNELS(NUM_CHANNELS)) tap ();
  hdp_win_if #(.ADDR_W(CAP_ADDR_W + 1)) win ();
  hdp_job_if cap_job ();
  hdp_job_if align_job ();
  hdp_capmem_if capmem ();
  hdp_tbl_wr_if tbl_wr ();
  hdp_stream_if stream ();
  hdp_pass_if pass ();

  // CONFIGURATION
  always_comb begin
    cfg.glob = '0;
    cfg.glob.align_corr_len = align_corr_len;
    cfg.glob.align_min_peak = align_min_peak;
    cfg.glob.wait_timeout = wait_timeout;
    cfg.glob.ep_peak = ep_peak;
    cfg.chan = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cfg.chan[ch].loop_delay = loop_delay[ch];
      cfg.chan[ch].settle = settle[ch];
    end
  end

  // JOBS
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

    align_job.req = align_req;
    align_job.job = '0;
    align_job.job.kind = JOB_ALIGN;
    align_job.job.channel = align_channel;
    align_job.job.win = align_win;
    align_job.abort = align_abort;
    align_job.verify = 1'b0;
    align_job.ep_base = '0;
    align_job.ep_prev = '0;
    align_job.ep_prev_valid = 1'b0;
  end

  assign cap_ready = cap_job.ready;
  assign cap_done = cap_job.done;
  assign cap_status = cap_job.status;
  assign cap_busy = cap_job.busy;
  assign align_ready = align_job.ready;
  assign align_done = align_job.done;
  assign align_status = align_job.status;
  assign align_busy = align_job.busy;

  // TAPS, WINDOW AND TABLE WRITES
  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tap.data[ch] = hdp_iq_t'(tap_data[ch]);
      tap.side[ch] = '{valid: tap_valid[ch], tdd: tap_tdd[ch], swap_lut: 1'b0, swap_poly: 1'b0};
    end
  end

  assign win.req = win_req;
  assign win.addr = win_addr;
  assign win_ack = win.ack;
  assign win_rdata = win.rdata;
  assign win_err = win.err;

  assign tbl_wr.valid = tbl_valid;
  assign tbl_wr.replica = 1'b1;
  assign tbl_wr.channel = '0;
  assign tbl_wr.stage = STAGE_POLY;
  assign tbl_wr.tap = tbl_tap;
  assign tbl_wr.node = tbl_node;
  assign tbl_wr.data = hdp_coef_t'(tbl_data);
  assign tbl_wr.cross_term = tbl_cross;
  assign tbl_wr.pairing_wr = 1'b0;
  assign tbl_wr.pairing = PAIRING_NONE;

  // PASSES
  assign pass.req = pass_req;
  assign pass.basis_on_x = pass_basis_on_x;
  assign pass.pairing = word_to_pairing(pass_pairing);
  assign pass.lms = pass_lms;
  assign pass.first = pass_first;
  assign pass.count = pass_count;
  always_comb begin
    for (int lane = 0; lane < CORR_LANES; lane++) begin
      pass.lane[lane]   = pass_lane[lane];
      pass_result[lane] = pass.result[lane];
    end
  end
  assign pass_ready = pass.ready;
  assign pass_done = pass.done;
  assign pass_sample_valid = pass.sample_valid;
  assign pass_sample_x_i = pass.sample.x_i;
  assign pass_sample_x_q = pass.sample.x_q;
  assign pass_sample_e_i = pass.sample.e_i;
  assign pass_sample_e_q = pass.sample.e_q;
  assign pass_sample_node = pass.sample.node;
  assign pass_sample_frac = pass.sample.frac;

  assign stream_valid = stream.valid;
  assign stream_last = stream.last;
  assign stream_x = stream.x_al;
  assign stream_r = stream.r_al;
  assign stream_y = stream.y_al;

  // UNITS
  hdp_cap #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) u_cap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .job(cap_job.engine),
      .tap(tap.dst),
      .plim_trip(plim_trip),
      .buffer_in_use(align_job.busy | solve_busy),
      .s_axis_obs_tdata(s_axis_obs_tdata),
      .s_axis_obs_tdest(s_axis_obs_tdest),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .capmem(capmem.slave),
      .win(win.slave)
  );

  hdp_align #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .job(align_job.engine),
      .capmem(capmem.master),
      .tbl_wr(tbl_wr.dst),
      .stream(stream.slave)
  );

  hdp_corr #(
      .POLY_ORDER  (POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES   (LUT_NODES),
      .CROSS_TERMS (CROSS_TERMS)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .stream(stream.master),
      .pass(pass.slave)
  );

endmodule
