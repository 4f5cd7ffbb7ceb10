// Registers and sequencer with the engines, the sample path and the windows left as flat ports.
module hdp_control_tb
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS  = 2,
    parameter int unsigned WIDE_MODE    = 1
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
    output logic [       32*NUM_CHANNELS-1:0] chan_plim_threshold,
    output logic [       32*NUM_CHANNELS-1:0] chan_pairing,
    input  logic [                      31:0] counter_base,

    // wide mode
    output logic [NUM_CHANNELS-1:0] cfg_wide,
    output logic [NUM_CHANNELS-1:0] cfg_flush,

    // a pair of ingress lanes on their own, with channel 0's commit entries and channel 1's arm
    input  logic [           1:0] ing_tvalid,
    input  logic [           1:0] ing_tdd,
    input  logic [4*SAMPLE_W-1:0] ing_tdata,
    input  logic                  ing_wide,
    input  logic                  ing_flush,
    input  logic                  ing_arm,
    input  logic [           1:0] ing_arm_at,
    input  logic [          31:0] ing_arm_sample,
    input  logic                  ing_disarm,
    input  logic                  ing_arm_odd,
    input  logic                  ing_preset,
    input  logic [          31:0] ing_preset_index,
    output logic [           1:0] ing_tready,
    output logic [           1:0] ing_armed,
    output logic [           1:0] ing_tag_issued,
    output logic [          63:0] ing_sample_index,
    output logic [           1:0] ing_valid,
    output logic [           1:0] ing_tdd_out,
    output logic [           1:0] ing_swap,
    output logic [4*SAMPLE_W-1:0] ing_data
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
      .CROSS_TERMS (CROSS_TERMS),
      .WIDE_MODE   (WIDE_MODE)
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
      .CROSS_TERMS (CROSS_TERMS),
      .WIDE_MODE   (WIDE_MODE)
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
    assign chan_plim_threshold[32*c+:32] = cfg.chan[c].plim_threshold;
    assign chan_pairing[32*c+:32] = pairing_to_word(cfg.chan[c].pairing);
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

  // INGRESS PAIR
  localparam int unsigned INGRESS_LANES = 2;

  hdp_cfg_if #(.NUM_CHANNELS(INGRESS_LANES)) ing_cfg ();
  hdp_bank_if #(.NUM_CHANNELS(INGRESS_LANES)) ing_bank ();
  hdp_ingress_link_if ing_link[INGRESS_LANES] ();

  assign ing_cfg.wide = {INGRESS_LANES{ing_wide}};
  assign ing_cfg.flush = {INGRESS_LANES{ing_flush}};
  assign ing_bank.arm = {ing_arm_odd, ing_arm};
  assign ing_bank.arm_at = {AT_NOW, hdp_commit_at_e'(ing_arm_at)};
  assign ing_bank.arm_sample = {32'd0, ing_arm_sample};
  assign ing_bank.arm_lut = 2'b00;
  assign ing_bank.arm_poly = 2'b11;
  assign ing_bank.disarm = {1'b0, ing_disarm};

  for (genvar lane = 0; lane < INGRESS_LANES; lane++) begin : g_ingress
    hdp_sample_if ingress_out ();

    hdp_ingress #(
        .NUM_CHANNELS(INGRESS_LANES),
        .CHANNEL(lane),
        .WIDE_MODE(1)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .s_axis_tdata(ing_tdata[2*SAMPLE_W*lane+:2*SAMPLE_W]),
        .s_axis_tvalid(ing_tvalid[lane]),
        .s_axis_tready(ing_tready[lane]),
        .tdd_tx_on(ing_tdd[lane]),
        .cfg(ing_cfg.unit),
        .bank(ing_bank.ingress),
        .link_out(ing_link[lane].src),
        .link_in(ing_link[lane^1].dst),
        .out(ingress_out.src)
    );

    assign ing_valid[lane] = ingress_out.side.valid;
    assign ing_tdd_out[lane] = ingress_out.side.tdd;
    assign ing_swap[lane] = ingress_out.side.swap_poly;
    assign ing_data[2*SAMPLE_W*lane+:2*SAMPLE_W] = ingress_out.data;
    assign ing_armed[lane] = ing_bank.armed[lane];
    assign ing_tag_issued[lane] = ing_bank.tag_issued[lane];
    assign ing_sample_index[32*lane+:32] = ing_bank.sample_index[lane];
  end

  // COUNTER PRESET
  // A test starts the counters near the wrap, which no test can reach by counting. The force is
  // held from one falling edge to the next, so the counters keep the value once it is released.
  always @(negedge clk) begin
    if (ing_preset) begin
      force g_ingress[0].u_ingress.count_q = ing_preset_index;
      force g_ingress[1].u_ingress.count_q = ing_preset_index + 32'd1;
    end else begin
      release g_ingress[0].u_ingress.count_q;
      release g_ingress[1].u_ingress.count_q;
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
  assign cfg_wide = cfg.wide;
  assign cfg_flush = cfg.flush;

endmodule
