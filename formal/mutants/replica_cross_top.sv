// The replica actuator with two cross terms, its table writes and samples at the ports.
module replica_cross_top
  import hdp_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           hdp_tbl_wr_if.dst tbl_wr,
    input  logic             set_identity,
    input  logic             in_valid,
    input  hdp_iq_t          in_data,
    output logic             out_valid,
    output hdp_iq_t          out_data
);

  hdp_replica #(
      .MEMORY_DEPTH(2),
      .CROSS_TERMS (2)
  ) u_replica (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_wr(tbl_wr),
      .set_identity(set_identity),
      .in_valid(in_valid),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_data(out_data)
  );

endmodule
