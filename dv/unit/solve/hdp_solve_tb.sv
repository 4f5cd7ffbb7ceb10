// Flat-port harness around hdp_solve for the unit bench.
module hdp_solve_tb
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES = 32,
    parameter int unsigned CROSS_TERMS = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                 job_req,
    output logic                 job_ready,
    input  logic [          2:0] job_kind,
    input  logic [CHANNEL_W-1:0] job_channel,
    input  logic [CAP_LEN_W-1:0] job_len,
    input  logic                 job_mode,
    input  logic [          5:0] job_exponent,
    input  logic [          7:0] job_sweeps,
    input  logic [         31:0] job_pairing,  // PAIRING register format
    input  logic                 job_verify,
    input  logic [     FP_W-1:0] job_ep_base,
    input  logic [     FP_W-1:0] job_ep_prev,
    input  logic                 job_ep_prev_valid,
    input  logic                 job_abort,
    output logic                 job_done,
    output logic [          3:0] job_status,
    output logic [     FP_W-1:0] job_ep,
    output logic                 job_ep_rose,
    output logic                 job_ep_close,
    output logic                 job_busy,

    output logic                                     pass_req,
    input  logic                                     pass_ready,
    output logic                                     pass_basis_on_x,
    output logic                                     pass_lms,
    output logic [                    CAP_LEN_W-1:0] pass_first,
    output logic [                    CAP_LEN_W-1:0] pass_count,
    output logic [CORR_LANES*(2+2*COEF_INDEX_W)-1:0] pass_lane,
    input  logic                                     pass_done,
    input  logic [            CORR_LANES*2*FP_W-1:0] pass_result,
    input  logic                                     pass_sample_valid,
    input  logic [      $bits(hdp_lms_sample_t)-1:0] pass_sample,

    output logic                 tbl_valid,
    output logic                 tbl_replica,
    output logic [CHANNEL_W-1:0] tbl_channel,
    output logic [          1:0] tbl_stage,
    output logic [          1:0] tbl_tap,
    output logic [   NODE_W-1:0] tbl_node,
    output logic [ 2*COEF_W-1:0] tbl_data,

    input logic [NUM_CHANNELS-1:0] bank_clear,
    input logic [NUM_CHANNELS-1:0] bank_poly_active,
    input logic [NUM_CHANNELS-1:0] bank_lut_active,

    input  logic                    win_req,
    input  logic [CHANNEL_W+10-1:0] win_addr,
    output logic                    win_ack,
    output logic [            31:0] win_rdata,
    output logic                    win_err,

    input logic [FP_W-1:0] conv_threshold,
    input logic [FP_W-1:0] singular_threshold,
    input logic [FP_W-1:0] verify_margin,
    input logic [FP_W-1:0] verify_floor
);

  hdp_cfg_if #(.NUM_CHANNELS(NUM_CHANNELS)) cfg ();
  hdp_job_if job ();
  hdp_pass_if pass ();
  hdp_tbl_wr_if tbl_wr ();
  hdp_bank_if #(.NUM_CHANNELS(NUM_CHANNELS)) bank ();
  hdp_win_if #(.ADDR_W(CHANNEL_W + 10)) win ();

  // CONFIGURATION
  always_comb begin
    cfg.glob = '0;
    cfg.glob.conv_threshold = conv_threshold;
    cfg.glob.singular_threshold = singular_threshold;
    cfg.glob.verify_margin = verify_margin;
    cfg.glob.verify_floor = verify_floor;
    cfg.chan = '0;
  end

  // JOB
  always_comb begin
    job.req = job_req;
    job.job = '0;
    job.job.kind = hdp_job_e'(job_kind);
    job.job.channel = job_channel;
    job.job.len = job_len;
    job.job.mode = hdp_solve_mode_e'(job_mode);
    job.job.exponent = job_exponent;
    job.job.sweeps = job_sweeps;
    job.job.pairing = word_to_pairing(job_pairing);
    job.verify = job_verify;
    job.ep_base = job_ep_base;
    job.ep_prev = job_ep_prev;
    job.ep_prev_valid = job_ep_prev_valid;
    job.abort = job_abort;
  end

  assign job_ready = job.ready;
  assign job_done = job.done;
  assign job_status = job.status;
  assign job_ep = job.ep;
  assign job_ep_rose = job.ep_rose;
  assign job_ep_close = job.ep_close;
  assign job_busy = job.busy;

  // PASSES
  assign pass_req = pass.req;
  assign pass.ready = pass_ready;
  assign pass_basis_on_x = pass.basis_on_x;
  assign pass_lms = pass.lms;
  assign pass_first = pass.first;
  assign pass_count = pass.count;
  assign pass_lane = pass.lane;
  assign pass.done = pass_done;
  assign pass.result = pass_result;
  assign pass.sample_valid = pass_sample_valid;
  assign pass.sample = pass_sample;

  // TABLE WRITES
  assign tbl_valid = tbl_wr.valid;
  assign tbl_replica = tbl_wr.replica;
  assign tbl_channel = tbl_wr.channel;
  assign tbl_stage = tbl_wr.stage;
  assign tbl_tap = tbl_wr.tap;
  assign tbl_node = tbl_wr.node;
  assign tbl_data = tbl_wr.data;

  // BANKS
  always_comb begin
    bank.arm = '0;
    bank.arm_at = '0;
    bank.arm_sample = '0;
    bank.arm_lut = '0;
    bank.arm_poly = '0;
    bank.disarm = '0;
    bank.armed = '0;
    bank.tag_issued = '0;
    bank.sample_index = '0;
    bank.lut_swapped = '0;
    bank.poly_swapped = '0;
    bank.lut_active = bank_lut_active;
    bank.clear = bank_clear;
    bank.poly_active = bank_poly_active;
  end

  // WINDOW
  assign win.req   = win_req;
  assign win.addr  = win_addr;
  assign win_ack   = win.ack;
  assign win_rdata = win.rdata;
  assign win_err   = win.err;

  hdp_solve #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .CROSS_TERMS(CROSS_TERMS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .job(job.engine),
      .pass(pass.master),
      .tbl_wr(tbl_wr.src),
      .bank(bank.mon),
      .win(win.slave)
  );

endmodule
