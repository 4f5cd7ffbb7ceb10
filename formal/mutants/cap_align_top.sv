// The capture unit and the alignment engine joined by the capture memory interface alone.
module cap_align_top
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

           hdp_cfg_if.unit                        cfg,
           hdp_job_if.engine                      cap_job,
           hdp_job_if.engine                      align_job,
           hdp_tap_if.dst                         tap,
    input  logic               [NUM_CHANNELS-1:0] plim_trip,
    input  logic                                  buffer_in_use,
    input  logic               [     2*OBS_W-1:0] s_axis_obs_tdata,
    input  logic               [   CHANNEL_W-1:0] s_axis_obs_tdest,
    input  logic                                  s_axis_obs_tvalid,
    output logic                                  s_axis_obs_tready,
    output logic               [   CHANNEL_W-1:0] orx_sel,
    output logic                                  orx_en,
           hdp_win_if.slave                       win,
           hdp_tbl_wr_if.dst                      tbl_wr,
           hdp_stream_if.slave                    stream
);

  hdp_capmem_if capmem ();

  hdp_cap #(
      .NUM_CHANNELS(NUM_CHANNELS)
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
      .capmem(capmem.slave),
      .win(win)
  );

  hdp_align #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .job(align_job),
      .capmem(capmem.master),
      .tbl_wr(tbl_wr),
      .stream(stream)
  );

endmodule
