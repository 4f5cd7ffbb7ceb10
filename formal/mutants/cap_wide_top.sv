// The capture unit alone in a two-channel build with wide mode, every interface at the ports.
module cap_wide_top
  import hdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

           hdp_cfg_if.unit                 cfg,
           hdp_job_if.engine               cap_job,
           hdp_tap_if.dst                  tap,
    input  logic             [        1:0] plim_trip,
    input  logic                           buffer_in_use,
    input  logic             [4*OBS_W-1:0] s_axis_obs_tdata,
    input  logic             [CHANNEL_W-1:0] s_axis_obs_tdest,
    input  logic                           s_axis_obs_tvalid,
    output logic                           s_axis_obs_tready,
    output logic             [CHANNEL_W-1:0] orx_sel,
    output logic                           orx_en,
    output logic                           orx_wide,
           hdp_capmem_if.slave             capmem,
           hdp_win_if.slave                win
);

  hdp_cap #(
      .NUM_CHANNELS(2),
      .WIDE_MODE(1)
  ) u_cap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .job(cap_job),
      .tap(tap),
      .plim_trip(plim_trip),
      .buffer_in_use(buffer_in_use),
      .s_axis_obs_tdata(s_axis_obs_tdata),
      .s_axis_obs_tdest(s_axis_obs_tdest),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .capmem(capmem),
      .win(win)
  );

endmodule
