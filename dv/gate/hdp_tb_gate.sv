// Harness of the synthesized hdp_top with the ports of the sample-path testbench top.
module hdp_tb_gate
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1,
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES = 32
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

    // observation receiver
    input  logic [  2*OBS_W-1:0] s_axis_obs_tdata,
    input  logic [CHANNEL_W-1:0] s_axis_obs_tdest,
    input  logic                 s_axis_obs_tvalid,
    output logic                 s_axis_obs_tready,
    output logic [CHANNEL_W-1:0] orx_sel,
    output logic                 orx_en,
    output logic                 irq,

    // STAND-IN PORTS
    // The netlist has no internal interfaces to force, so these are read and never used.
    input logic [31:0] tb_standin,
    input logic tb_tbl_valid,
    input logic [CHANNEL_W-1:0] tb_tbl_channel,
    input logic [1:0] tb_tbl_stage,
    input logic [1:0] tb_tbl_tap,
    input logic [NODE_W-1:0] tb_tbl_node,
    input logic [2*COEF_W-1:0] tb_tbl_data,
    input logic [NUM_CHANNELS-1:0] tb_arm,
    input logic [2*NUM_CHANNELS-1:0] tb_arm_at,
    input logic [NUM_CHANNELS*SAMPLE_INDEX_W-1:0] tb_arm_sample,
    input logic [NUM_CHANNELS-1:0] tb_arm_lut,
    input logic [NUM_CHANNELS-1:0] tb_arm_poly,
    input logic [NUM_CHANNELS-1:0] tb_disarm,
    input logic [NUM_CHANNELS-1:0] tb_clear,
    output logic [NUM_CHANNELS-1:0] tb_armed,
    output logic [NUM_CHANNELS-1:0] tb_tag_issued,
    output logic [NUM_CHANNELS*SAMPLE_INDEX_W-1:0] tb_sample_index,
    output logic [NUM_CHANNELS-1:0] tb_lut_swapped,
    output logic [NUM_CHANNELS-1:0] tb_poly_swapped,
    output logic [NUM_CHANNELS-1:0] tb_lut_active,
    output logic [NUM_CHANNELS-1:0] tb_poly_active,
    output logic [NUM_CHANNELS*32-1:0] tb_sat_count,
    output logic [NUM_CHANNELS*32-1:0] tb_cfr_skipped,
    input logic [NUM_CHANNELS*CFR_STAGES*16-1:0] tb_cfr_threshold,
    input logic [NUM_CHANNELS*CFR_STAGES*CFR_WIN_W-1:0] tb_cfr_window,
    input logic tb_pulse_valid,
    input logic [CHANNEL_W-1:0] tb_pulse_channel,
    input logic tb_pulse_stage,
    input logic [CFR_TAP_W-1:0] tb_pulse_tap,
    input logic [2*SAMPLE_W-1:0] tb_pulse_data,

    // every control output known, sampled by the test after reset
    output logic controls_known
);

  logic orx_wide;

  hdp_top dut (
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
      .s_axis_tx_tdata(s_axis_tx_tdata),
      .s_axis_tx_tvalid(s_axis_tx_tvalid),
      .s_axis_tx_tready(s_axis_tx_tready),
      .tdd_tx_on(tdd_tx_on),
      .tx_out_data(tx_out_data),
      .tx_out_valid(tx_out_valid),
      .s_axis_obs_tdata(s_axis_obs_tdata),
      .s_axis_obs_tdest(s_axis_obs_tdest),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .irq(irq)
  );

  // MONITORS
  assign tb_armed = '0;
  assign tb_tag_issued = '0;
  assign tb_sample_index = '0;
  assign tb_lut_swapped = '0;
  assign tb_poly_swapped = '0;
  assign tb_lut_active = '0;
  assign tb_poly_active = '0;
  assign tb_sat_count = '0;
  assign tb_cfr_skipped = '0;

  // CONTROL OUTPUTS
  assign controls_known = !$isunknown(
      {pready, pslverr, s_axis_tx_tready, tx_out_valid, s_axis_obs_tready, orx_sel, orx_en, orx_wide, irq}
  );

endmodule
