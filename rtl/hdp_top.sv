// Four-transmitter crest-factor reduction and adaptive predistortion subsystem.
module hdp_top
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES = 32,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned WIDE_MODE = 1
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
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

    // transmit samples from baseband, {q, i} per channel
    input  logic [NUM_CHANNELS*2*SAMPLE_W-1:0] s_axis_tx_tdata,
    input  logic [            NUM_CHANNELS-1:0] s_axis_tx_tvalid,
    output logic [            NUM_CHANNELS-1:0] s_axis_tx_tready,
    input  logic [            NUM_CHANNELS-1:0] tdd_tx_on,

    // parallel output bus to the JESD204 transport, {q, i} per channel
    output logic [NUM_CHANNELS*2*SAMPLE_W-1:0] tx_out_data,
    output logic [            NUM_CHANNELS-1:0] tx_out_valid,

    // observation receiver samples, {q, i} of 14 bits each, two per beat with wide mode built
    input  logic [(1+wide_built(WIDE_MODE, NUM_CHANNELS))*2*OBS_W-1:0] s_axis_obs_tdata,
    input  logic [CHANNEL_W-1:0] s_axis_obs_tdest,
    input  logic               s_axis_obs_tvalid,
    output logic               s_axis_obs_tready,

    // observation switch
    output logic [CHANNEL_W-1:0] orx_sel,
    output logic                 orx_en,
    output logic                 orx_wide,

    output logic irq
);

  localparam int unsigned WIDE = wide_built(WIDE_MODE, NUM_CHANNELS);

  // SHARED CONNECTIONS
  hdp_cfg_if #(.NUM_CHANNELS(NUM_CHANNELS)) cfg ();
  hdp_cmd_if #(.NUM_CHANNELS(NUM_CHANNELS)) cmd_bus ();
  hdp_bank_if #(.NUM_CHANNELS(NUM_CHANNELS)) bank ();
  hdp_tap_if #(.NUM_CHANNELS(NUM_CHANNELS)) tap ();
  hdp_tbl_wr_if tbl_wr ();
  hdp_pulse_wr_if pulse_wr ();
  hdp_win_if #(.ADDR_W(CAP_ADDR_W + 1)) cap_win ();
  hdp_win_if #(.ADDR_W(CHANNEL_W + 10)) coef_win ();
  hdp_job_if cap_job ();
  hdp_job_if align_job ();
  hdp_job_if solve_job ();
  hdp_capmem_if capmem ();
  hdp_stream_if stream ();
  hdp_pass_if pass ();

  logic [NUM_CHANNELS-1:0] plim_trip;

  hdp_mpoly_link_if #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) mpoly_link[NUM_CHANNELS] ();
  hdp_prot_link_if prot_link[NUM_CHANNELS] ();
  hdp_ingress_link_if ingress_link[NUM_CHANNELS] ();
  hdp_cfr_link_if cfr_link[NUM_CHANNELS] ();

  // SAMPLE PATH PER CHANNEL
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    hdp_sample_if ingress_out ();
    hdp_sample_if cfr_out ();
    hdp_sample_if lut_out ();
    hdp_sample_if mpoly_out ();
    logic lut_sat;
    logic mpoly_sat;

    hdp_ingress #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL(ch),
        .WIDE_MODE(WIDE)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .s_axis_tdata(s_axis_tx_tdata[ch*2*SAMPLE_W+:2*SAMPLE_W]),
        .s_axis_tvalid(s_axis_tx_tvalid[ch]),
        .s_axis_tready(s_axis_tx_tready[ch]),
        .tdd_tx_on(tdd_tx_on[ch]),
        .cfg(cfg.unit),
        .bank(bank.ingress),
        .link_out(ingress_link[ch].src),
        .link_in(ingress_link[(ch ^ 1) < NUM_CHANNELS ? ch ^ 1 : ch].dst),
        .out(ingress_out.src)
    );

    hdp_cfr #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL(ch),
        .WIDE_MODE(WIDE)
    ) u_cfr (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.cfr),
        .pulse_wr(pulse_wr.dst),
        .in(ingress_out.dst),
        .out(cfr_out.src),
        .link_out(cfr_link[ch].src),
        .link_in(cfr_link[(ch ^ 1) < NUM_CHANNELS ? ch ^ 1 : ch].dst)
    );

    assign tap.data[ch] = cfr_out.data;
    assign tap.side[ch] = cfr_out.side;

    hdp_lut #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL(ch),
        .LUT_NODES(LUT_NODES),
        .WIDE_MODE(WIDE)
    ) u_lut (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.unit),
        .tbl_wr(tbl_wr.dst),
        .bank(bank.lut),
        .in(cfr_out.dst),
        .out(lut_out.src),
        .out_sat(lut_sat)
    );

    hdp_mpoly #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL(ch),
        .MEMORY_DEPTH(MEMORY_DEPTH),
        .CROSS_TERMS(CROSS_TERMS),
        .WIDE_MODE(WIDE)
    ) u_mpoly (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.unit),
        .tbl_wr(tbl_wr.dst),
        .bank(bank.poly),
        .in(lut_out.dst),
        .in_sat(lut_sat),
        .out(mpoly_out.src),
        .out_sat(mpoly_sat),
        .link_out(mpoly_link[ch].src),
        .link_in(mpoly_link[(ch ^ 1) < NUM_CHANNELS ? ch ^ 1 : ch].dst)
    );

    hdp_prot #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL(ch),
        .WIDE_MODE(WIDE)
    ) u_prot (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.prot),
        .clear(bank.clear[ch]),
        .in(mpoly_out.dst),
        .in_sat(mpoly_sat),
        .source(ingress_out.dst),
        .link_out(prot_link[ch].src),
        .link_in(prot_link[(ch ^ 1) < NUM_CHANNELS ? ch ^ 1 : ch].dst),
        .plim_trip(plim_trip[ch]),
        .tx_out_data(tx_out_data[ch*2*SAMPLE_W+:2*SAMPLE_W]),
        .tx_out_valid(tx_out_valid[ch])
    );
  end

  // OBSERVATION AND ADAPTATION
  hdp_cap #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS),
      .WIDE_MODE   (WIDE)
  ) u_cap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .job(cap_job.engine),
      .tap(tap.dst),
      .plim_trip(plim_trip),
      .buffer_in_use(align_job.busy | solve_job.busy),
      .s_axis_obs_tdata(s_axis_obs_tdata),
      .s_axis_obs_tdest(s_axis_obs_tdest),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .capmem(capmem.slave),
      .win(cap_win.slave)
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
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .CROSS_TERMS(CROSS_TERMS)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .stream(stream.master),
      .pass(pass.slave)
  );

  hdp_solve #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .CROSS_TERMS(CROSS_TERMS)
  ) u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .job(solve_job.engine),
      .pass(pass.master),
      .tbl_wr(tbl_wr.src),
      .bank(bank.mon),
      .win(coef_win.slave)
  );

  hdp_seq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS(CROSS_TERMS),
      .WIDE_MODE(WIDE)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .cmd(cmd_bus.seq),
      .bank(bank.seq),
      .plim_trip(plim_trip),
      .cap_job(cap_job.seq),
      .align_job(align_job.seq),
      .solve_job(solve_job.seq)
  );

  hdp_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .CROSS_TERMS(CROSS_TERMS),
      .WIDE_MODE(WIDE)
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
      .cmd(cmd_bus.regs),
      .pulse_wr(pulse_wr.src),
      .cap_win(cap_win.master),
      .coef_win(coef_win.master)
  );

endmodule
