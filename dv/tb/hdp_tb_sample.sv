// Sample-path testbench top that stands in for the solver, the sequencer and optionally the registers.
module hdp_tb_sample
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

    // transmit samples
    input  logic [NUM_CHANNELS*2*SAMPLE_W-1:0] s_axis_tx_tdata,
    input  logic [           NUM_CHANNELS-1:0] s_axis_tx_tvalid,
    output logic [           NUM_CHANNELS-1:0] s_axis_tx_tready,
    input  logic [           NUM_CHANNELS-1:0] tdd_tx_on,
    output logic [NUM_CHANNELS*2*SAMPLE_W-1:0] tx_out_data,
    output logic [           NUM_CHANNELS-1:0] tx_out_valid,

    // observation receiver, held idle by the sample-path tests
    input  logic [(1+wide_built(WIDE_MODE, NUM_CHANNELS))*2*OBS_W-1:0] s_axis_obs_tdata,
    input  logic [CHANNEL_W-1:0] s_axis_obs_tdest,
    input  logic                 s_axis_obs_tvalid,
    output logic                 s_axis_obs_tready,
    output logic [CHANNEL_W-1:0] orx_sel,
    output logic                 orx_en,
    output logic                 orx_wide,
    output logic                 irq,

    // stand-ins are forced only while tb_standin holds STANDIN_KEY
    input logic [31:0] tb_standin,

    // table writes in place of the solver
    input logic                 tb_tbl_valid,
    input logic [CHANNEL_W-1:0] tb_tbl_channel,
    input logic [          1:0] tb_tbl_stage,
    input logic [          1:0] tb_tbl_tap,
    input logic [   NODE_W-1:0] tb_tbl_node,
    input logic [ 2*COEF_W-1:0] tb_tbl_data,        // {q, i}
    input logic                 tb_tbl_cross,       // tap is a cross term
    input logic                 tb_tbl_pairing_wr,
    input logic [         31:0] tb_tbl_pairing,     // PAIRING format

    // commit arming in place of the sequencer
    input logic [               NUM_CHANNELS-1:0] tb_arm,
    input logic [             2*NUM_CHANNELS-1:0] tb_arm_at,
    input logic [NUM_CHANNELS*SAMPLE_INDEX_W-1:0] tb_arm_sample,
    input logic [               NUM_CHANNELS-1:0] tb_arm_lut,
    input logic [               NUM_CHANNELS-1:0] tb_arm_poly,
    input logic [               NUM_CHANNELS-1:0] tb_disarm,
    input logic [               NUM_CHANNELS-1:0] tb_clear,

    // bank monitors
    output logic [               NUM_CHANNELS-1:0] tb_armed,
    output logic [               NUM_CHANNELS-1:0] tb_tag_issued,
    output logic [NUM_CHANNELS*SAMPLE_INDEX_W-1:0] tb_sample_index,
    output logic [               NUM_CHANNELS-1:0] tb_lut_swapped,
    output logic [               NUM_CHANNELS-1:0] tb_poly_swapped,
    output logic [               NUM_CHANNELS-1:0] tb_lut_active,
    output logic [               NUM_CHANNELS-1:0] tb_poly_active,

    // counters
    output logic [NUM_CHANNELS*32-1:0] tb_sat_count,
    output logic [NUM_CHANNELS*32-1:0] tb_cfr_skipped,

    // CFR configuration in place of the registers (plusarg hdp_cfg_force)
    input logic [       NUM_CHANNELS*CFR_STAGES*16-1:0] tb_cfr_threshold,
    input logic [NUM_CHANNELS*CFR_STAGES*CFR_WIN_W-1:0] tb_cfr_window,
    input logic                                         tb_pulse_valid,
    input logic [                        CHANNEL_W-1:0] tb_pulse_channel,
    input logic                                         tb_pulse_stage,
    input logic [                        CFR_TAP_W-1:0] tb_pulse_tap,
    input logic [                       2*SAMPLE_W-1:0] tb_pulse_data      // {q, i}
);

  // STREAM PLAYER
  // While the player drives, the stream ports of this top are not connected to the design. The
  // reset and the observation input are taken from the player only in the modes that play them.
  localparam int unsigned WATCH_W = NUM_CHANNELS * (2 + 2 * SAMPLE_W + 5);
  localparam int unsigned WIDE = wide_built(WIDE_MODE, NUM_CHANNELS);

  logic                               loop_drive;
  logic                               loop_reset_drive;
  logic                               loop_observe;
  logic                               loop_rst_n;
  logic [                WATCH_W-1:0] loop_watch;
  logic [NUM_CHANNELS*2*SAMPLE_W-1:0] loop_tx_tdata;
  logic [           NUM_CHANNELS-1:0] loop_tx_tvalid;
  logic [           NUM_CHANNELS-1:0] loop_tdd_tx_on;
  logic [       (1+WIDE)*2*OBS_W-1:0] loop_obs_tdata;
  logic [              CHANNEL_W-1:0] loop_obs_tdest;
  logic                               loop_obs_tvalid;

  // {poly_swapped, lut_swapped, tag_issued, poly_active, lut_active, tx_out_data, tx_out_valid, tready}
  assign loop_watch = {
    tb_poly_swapped,
    tb_lut_swapped,
    tb_tag_issued,
    tb_poly_active,
    tb_lut_active,
    tx_out_data,
    tx_out_valid,
    s_axis_tx_tready
  };

  hdp_tb_loop #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .WATCH_W(WATCH_W),
      .WIDE(WIDE)
  ) loop (
      .clk(clk),
      .tx_out_data(tx_out_data),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .watch(loop_watch),
      .drive(loop_drive),
      .reset_drive(loop_reset_drive),
      .observe(loop_observe),
      .rst_n(loop_rst_n),
      .tx_tdata(loop_tx_tdata),
      .tx_tvalid(loop_tx_tvalid),
      .tdd_tx_on(loop_tdd_tx_on),
      .obs_tdata(loop_obs_tdata),
      .obs_tdest(loop_obs_tdest),
      .obs_tvalid(loop_obs_tvalid)
  );

  logic                               dut_rst_n;
  logic [NUM_CHANNELS*2*SAMPLE_W-1:0] dut_tx_tdata;
  logic [           NUM_CHANNELS-1:0] dut_tx_tvalid;
  logic [           NUM_CHANNELS-1:0] dut_tdd_tx_on;
  logic [$bits(s_axis_obs_tdata)-1:0] dut_obs_tdata;
  logic [              CHANNEL_W-1:0] dut_obs_tdest;
  logic                               dut_obs_tvalid;

  assign dut_rst_n = loop_drive && loop_reset_drive ? loop_rst_n : rst_n;
  assign dut_tx_tdata = loop_drive ? loop_tx_tdata : s_axis_tx_tdata;
  assign dut_tx_tvalid = loop_drive ? loop_tx_tvalid : s_axis_tx_tvalid;
  assign dut_tdd_tx_on = loop_drive ? loop_tdd_tx_on : tdd_tx_on;
  assign dut_obs_tdata = loop_drive && loop_observe ? loop_obs_tdata : s_axis_obs_tdata;
  assign dut_obs_tdest = loop_drive && loop_observe ? loop_obs_tdest : s_axis_obs_tdest;
  assign dut_obs_tvalid = loop_drive && loop_observe ? loop_obs_tvalid : s_axis_obs_tvalid;

  hdp_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .CROSS_TERMS(CROSS_TERMS),
      .WIDE_MODE(WIDE_MODE)
  ) dut (
      .clk(clk),
      .rst_n(dut_rst_n),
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
      .s_axis_tx_tdata(dut_tx_tdata),
      .s_axis_tx_tvalid(dut_tx_tvalid),
      .s_axis_tx_tready(s_axis_tx_tready),
      .tdd_tx_on(dut_tdd_tx_on),
      .tx_out_data(tx_out_data),
      .tx_out_valid(tx_out_valid),
      .s_axis_obs_tdata(dut_obs_tdata),
      .s_axis_obs_tdest(dut_obs_tdest),
      .s_axis_obs_tvalid(dut_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .irq(irq)
  );

  // CHANNEL CONFIGURATION
  hdp_chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      chan_cfg[ch] = '0;
      chan_cfg[ch].settle = 16'd256;
      chan_cfg[ch].plim_threshold = '1;
      for (int stage = 0; stage < CFR_STAGES; stage++) begin
        chan_cfg[ch].cfr_threshold[stage] = tb_cfr_threshold[(ch*CFR_STAGES+stage)*16+:16];
        chan_cfg[ch].cfr_window[stage] = tb_cfr_window[(ch*CFR_STAGES+stage)*CFR_WIN_W+:CFR_WIN_W];
      end
    end
  end

  hdp_commit_at_e [NUM_CHANNELS-1:0] arm_at;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      arm_at[ch] = hdp_commit_at_e'(tb_arm_at[2*ch+:2]);
    end
  end

  // STAND-INS BY FORCE
  // The whole interface member is forced, because a force on a part of a variable is not legal.
  // The switch is a 32-bit key rather than one bit, so that tests which leave it undriven, or start
  // from a random state, never get the stand-ins by accident.
  localparam logic [31:0] STANDIN_KEY = 32'h5354_4e44;

  // Every force is repeated when its value changes, because one simulator takes the value of a
  // forced expression only when the force statement runs. Releases are made from a clocked block,
  // because a level-sensitive block that releases can miss a change of its inputs.
  logic standin_on;

  assign standin_on = tb_standin === STANDIN_KEY;

`ifndef HDP_TB_NO_STANDIN
  /* verilator lint_off LATCH */  // forces only, no storage is meant
  always @* begin
    if (standin_on) begin
      force dut.tbl_wr.valid = tb_tbl_valid;
      force dut.tbl_wr.replica = 1'b0;
      force dut.tbl_wr.channel = tb_tbl_channel;
      force dut.tbl_wr.stage = hdp_stage_e'(tb_tbl_stage);
      force dut.tbl_wr.tap = tb_tbl_tap;
      force dut.tbl_wr.node = tb_tbl_node;
      force dut.tbl_wr.data = tb_tbl_data;
      force dut.tbl_wr.cross_term = tb_tbl_cross;
      force dut.tbl_wr.pairing_wr = tb_tbl_pairing_wr;
      force dut.tbl_wr.pairing = word_to_pairing(tb_tbl_pairing);

      force dut.bank.arm = tb_arm;
      force dut.bank.arm_at = arm_at;
      force dut.bank.arm_sample = tb_arm_sample;
      force dut.bank.arm_lut = tb_arm_lut;
      force dut.bank.arm_poly = tb_arm_poly;
      force dut.bank.disarm = tb_disarm;
      force dut.bank.clear = tb_clear;
    end
  end
  /* verilator lint_on LATCH */

  always @(posedge clk) begin
    if (!standin_on) begin
      release dut.tbl_wr.valid;
      release dut.tbl_wr.replica;
      release dut.tbl_wr.channel;
      release dut.tbl_wr.stage;
      release dut.tbl_wr.tap;
      release dut.tbl_wr.node;
      release dut.tbl_wr.data;
      release dut.tbl_wr.cross_term;
      release dut.tbl_wr.pairing_wr;
      release dut.tbl_wr.pairing;

      release dut.bank.arm;
      release dut.bank.arm_at;
      release dut.bank.arm_sample;
      release dut.bank.arm_lut;
      release dut.bank.arm_poly;
      release dut.bank.disarm;
      release dut.bank.clear;
    end
  end

  // Registers stand-in, chosen for the whole run by the plusarg hdp_cfg_force
  logic cfg_force;

  initial cfg_force = $test$plusargs("hdp_cfg_force");

  /* verilator lint_off LATCH */  // forces only, no storage is meant
  always @* begin
    if (cfg_force) begin
      force dut.cfg.chan = chan_cfg;
      force dut.pulse_wr.valid = tb_pulse_valid;
      force dut.pulse_wr.channel = tb_pulse_channel;
      force dut.pulse_wr.stage = tb_pulse_stage;
      force dut.pulse_wr.tap = tb_pulse_tap;
      force dut.pulse_wr.data = tb_pulse_data;
    end
  end
  /* verilator lint_on LATCH */
`else
  // NO STAND-INS
  // The build without forces runs only tests that use the design's own solver, sequencer and
  // registers. A test that drives a stand-in with the key set, or asks for the forced registers,
  // is stopped here rather than passing on a design that ignores its writes.
  always_ff @(posedge clk) begin
    if (standin_on && (tb_tbl_valid === 1'b1 || tb_tbl_pairing_wr === 1'b1 || |tb_arm === 1'b1
        || |tb_disarm === 1'b1 || |tb_clear === 1'b1)) begin
      $fatal(1, "stand-in table write, arm, disarm or clear in a build without stand-ins");
    end
    if (tb_pulse_valid === 1'b1) begin
      $fatal(1, "stand-in pulse write in a build without stand-ins");
    end
  end

  initial begin
    if ($test$plusargs("hdp_cfg_force")) begin
      $fatal(1, "plusarg hdp_cfg_force given to a build without stand-ins");
    end
  end
`endif

  // MONITORS
  assign tb_armed = dut.bank.armed;
  assign tb_tag_issued = dut.bank.tag_issued;
  assign tb_sample_index = dut.bank.sample_index;
  assign tb_lut_swapped = dut.bank.lut_swapped;
  assign tb_poly_swapped = dut.bank.poly_swapped;
  assign tb_lut_active = dut.bank.lut_active;
  assign tb_poly_active = dut.bank.poly_active;
  assign tb_sat_count = dut.cfg.sat_count;
  assign tb_cfr_skipped = dut.cfg.cfr_skipped;

endmodule
