// The alignment engine and the sequencer joined by the ALIGN job interface alone.
module align_seq_top
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

          hdp_cfg_if.unit                         cfg,
          hdp_capmem_if.master                    capmem,
          hdp_tbl_wr_if.dst                       tbl_wr,
          hdp_stream_if.slave                     stream,
          hdp_cmd_if.seq                          cmd,
          hdp_bank_if.seq                         bank,
    input logic                [NUM_CHANNELS-1:0] plim_trip,
          hdp_job_if.seq                          cap_job,
          hdp_job_if.seq                          solve_job
);

  hdp_job_if align_job ();

  hdp_align #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_align (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .job(align_job.engine),
      .capmem(capmem),
      .tbl_wr(tbl_wr),
      .stream(stream)
  );

  hdp_seq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .cmd(cmd),
      .bank(bank),
      .plim_trip(plim_trip),
      .cap_job(cap_job),
      .align_job(align_job.seq),
      .solve_job(solve_job)
  );

endmodule
