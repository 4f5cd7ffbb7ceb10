// Registers and sequencer with the engines, the sample path and the windows left as flat ports.
module hdp_control_tb
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS  = 2
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic [PADDR_W-1:0] paddr,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,
    output logic               irq,

    input logic [NUM_CHANNELS-1:0] plim_trip,

    // bank interface
    output logic [               NUM_CHANNELS-1:0] bank_arm,
    output logic [             2*NUM_CHANNELS-1:0] bank_arm_at,
    output logic [SAMPLE_INDEX_W*NUM_CHANNELS-1:0] bank_arm_sample,
    output logic [               NUM_CHANNELS-1:0] bank_arm_lut,
    output logic [               NUM_CHANNELS-1:0] bank_arm_poly,
    output logic [               NUM_CHANNELS-1:0] bank_disarm,
    output logic [               NUM_CHANNELS-1:0] bank_clear,
    input  logic [               NUM_CHANNELS-1:0] bank_armed,
    input  logic [               NUM_CHANNELS-1:0] bank_tag_issued,
    input  logic [SAMPLE_INDEX_W*NUM_CHANNELS-1:0] bank_sample_index,
    input  logic [               NUM_CHANNELS-1:0] bank_lut_swapped,
    input  logic [               NUM_CHANNELS-1:0] bank_poly_swapped,

    // engines, index 0 capture, 1 alignment, 2 solver
    output logic [            2:0] eng_req,
    input  logic [            2:0] eng_ready,
    output logic [        3*3-1:0] eng_kind,
    output logic [        3*3-1:0] eng_channel,
    output logic [3*CAP_LEN_W-1:0] eng_len,
    output logic [            2:0] eng_trig,
    output logic [        3*7-1:0] eng_win,
    output logic [            2:0] eng_mode,
    output logic [        3*6-1:0] eng_exponent,
    output logic [        3*8-1:0] eng_sweeps,
    output logic [       3*32-1:0] eng_pairing,
    output logic [            2:0] eng_verify,
    output logic [     3*FP_W-1:0] eng_ep_base,
    output logic [     3*FP_W-1:0] eng_ep_prev,
    output logic [            2:0] eng_ep_prev_valid,
    output logic [            2:0] eng_abort,
    input  logic [            2:0] eng_done,
    input  logic [        3*4-1:0] eng_status,
    input  logic [            2:0] eng_busy,
    input  logic [       FP_W-1:0] solve_ep,
    input  logic                   solve_ep_rose,
    input  logic                   solve_ep_close,

    // windows
    output logic                 cap_win_req,
    output logic [ CAP_ADDR_W:0] cap_win_addr,
    input  logic                 cap_win_ack,
    input  logic [         31:0] cap_win_rdata,
    input  logic                 cap_win_err,
    output logic                 coef_win_req,
    output logic [CHANNEL_W+9:0] coef_win_addr,
    input  logic                 coef_win_ack,
    input  logic [         31:0] coef_win_rdata,
    input  logic                 coef_win_err,

    // pulse port and configuration
    output logic                              pulse_valid,
    output logic [             CHANNEL_W-1:0] pulse_channel,
    output logic                              pulse_stage,
    output logic [             CFR_TAP_W-1:0] pulse_tap,
    output logic [                      31:0] pulse_data,
    output logic [                      31:0] glob_wait_timeout,
    output logic [                      31:0] glob_lease_timeout,
    output logic [                  FP_W-1:0] glob_conv_threshold,
    output logic [                  FP_W-1:0] glob_verify_margin,
    output logic [                  FP_W-1:0] glob_verify_floor,
    output logic [              CAP_ADDR_W:0] glob_corr_len,
    output logic [       16*NUM_CHANNELS-1:0] chan_settle,
    output logic [CFR_WIN_W*NUM_CHANNELS-1:0] chan_cfr_window,
    input  logic [                      31:0] counter_base
);

  localparam int unsigned ENGINES = 3;

  hdp_cfg_if #(.NUM_CHANNELS(NUM_CHANNELS)) cfg ();
  hdp_cmd_if #(.NUM_CHANNELS(NUM_CHANNELS)) cmd ();
  hdp_bank_if #(.NUM_CHANNELS(NUM_CHANNELS)) bank ();
  hdp_pulse_wr_if pulse_wr ();
  hdp_win_if #(.ADDR_W(CAP_ADDR_W + 1)) cap_win ();
  hdp_win_if #(.ADDR_W(CHANNEL_W + 10)) coef_win ();
  hdp_job_if job[ENGINES] ();

  // UNITS UNDER TEST
  hdp_seq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .cmd(cmd.seq),
      .bank(bank.seq),
      .plim_trip(plim_trip),
      .cap_job(job[0].seq),
      .align_job(job[1].seq),
      .solve_job(job[2].seq)
  );

  hdp_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg.regs),
      .cmd(cmd.regs),
      .pulse_wr(pulse_wr.src),
      .cap_win(cap_win.master),
      .coef_win(coef_win.master)
  );

  // SAMPLE PATH SIDE
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    assign bank_arm_at[2*c+:2] = bank.arm_at[c];
    assign bank_arm_sample[SAMPLE_INDEX_W*c+:SAMPLE_INDEX_W] = bank.arm_sample[c];
    assign bank.sample_index[c] = bank_sample_index[SAMPLE_INDEX_W*c+:SAMPLE_INDEX_W];
    assign cfg.meter_in[c] = counter_base + 32'(4 * c);
    assign cfg.meter_out[c] = counter_base + 32'(4 * c + 1);
    assign cfg.sat_count[c] = counter_base + 32'(4 * c + 2);
    assign cfg.cfr_skipped[c] = counter_base + 32'(4 * c + 3);
    assign chan_settle[16*c+:16] = cfg.chan[c].settle;
    assign chan_cfr_window[CFR_WIN_W*c+:CFR_WIN_W] = cfg.chan[c].cfr_window[1];
  end

  assign bank_arm = bank.arm;
  assign bank_arm_lut = bank.arm_lut;
  assign bank_arm_poly = bank.arm_poly;
  assign bank_disarm = bank.disarm;
  assign bank_clear = bank.clear;
  assign bank.armed = bank_armed;
  assign bank.tag_issued = bank_tag_issued;
  assign bank.lut_swapped = bank_lut_swapped;
  assign bank.poly_swapped = bank_poly_swapped;
  assign bank.lut_active = '0;
  assign bank.poly_active = '0;

  // ENGINES
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign eng_req[e] = job[e].req;
    assign job[e].ready = eng_ready[e];
    assign eng_kind[3*e+:3] = job[e].job.kind;
    assign eng_channel[3*e+:3] = job[e].job.channel;
    assign eng_len[CAP_LEN_W*e+:CAP_LEN_W] = job[e].job.len;
    assign eng_trig[e] = job[e].job.trig;
    assign eng_win[7*e+:7] = job[e].job.win;
    assign eng_mode[e] = job[e].job.mode;
    assign eng_exponent[6*e+:6] = job[e].job.exponent;
    assign eng_sweeps[8*e+:8] = job[e].job.sweeps;
    assign eng_pairing[32*e+:32] = pairing_to_word(job[e].job.pairing);
    assign eng_verify[e] = job[e].verify;
    assign eng_ep_base[FP_W*e+:FP_W] = job[e].ep_base;
    assign eng_ep_prev[FP_W*e+:FP_W] = job[e].ep_prev;
    assign eng_ep_prev_valid[e] = job[e].ep_prev_valid;
    assign eng_abort[e] = job[e].abort;
    assign job[e].done = eng_done[e];
    assign job[e].status = hdp_status_e'(eng_status[4*e+:4]);
    assign job[e].busy = eng_busy[e];

    // Only the solver measures EP.
    if (e == 2) begin : g_solver
      assign job[e].ep = solve_ep;
      assign job[e].ep_rose = solve_ep_rose;
      assign job[e].ep_close = solve_ep_close;
    end else begin : g_other
      assign job[e].ep = '0;
      assign job[e].ep_rose = 1'b0;
      assign job[e].ep_close = 1'b0;
    end
  end

  // WINDOWS
  assign cap_win_req = cap_win.req;
  assign cap_win_addr = cap_win.addr;
  assign cap_win.ack = cap_win_ack;
  assign cap_win.rdata = cap_win_rdata;
  assign cap_win.err = cap_win_err;
  assign coef_win_req = coef_win.req;
  assign coef_win_addr = coef_win.addr;
  assign coef_win.ack = coef_win_ack;
  assign coef_win.rdata = coef_win_rdata;
  assign coef_win.err = coef_win_err;

  // PULSE PORT AND CONFIGURATION
  assign pulse_valid = pulse_wr.valid;
  assign pulse_channel = pulse_wr.channel;
  assign pulse_stage = pulse_wr.stage;
  assign pulse_tap = pulse_wr.tap;
  assign pulse_data = pulse_wr.data;
  assign glob_wait_timeout = cfg.glob.wait_timeout;
  assign glob_lease_timeout = cfg.glob.lease_timeout;
  assign glob_conv_threshold = cfg.glob.conv_threshold;
  assign glob_verify_margin = cfg.glob.verify_margin;
  assign glob_verify_floor = cfg.glob.verify_floor;
  assign glob_corr_len = cfg.glob.align_corr_len;

endmodule
