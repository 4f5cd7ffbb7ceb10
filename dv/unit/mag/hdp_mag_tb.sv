// Harness that runs one sample stream through hdp_mag at 16, 32 and 64 nodes.
module hdp_mag_tb
  import hdp_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic signed [SAMPLE_W-1:0] in_i,
    input  logic signed [SAMPLE_W-1:0] in_q,
    input  logic        [         3:0] in_side,
    output logic        [  NODE_W-1:0] index_16,
    output logic        [    FRAC_W:0] frac_16,
    output logic        [  NODE_W-1:0] index_32,
    output logic        [    FRAC_W:0] frac_32,
    output logic        [  NODE_W-1:0] index_64,
    output logic        [    FRAC_W:0] frac_64,
    output logic signed [SAMPLE_W-1:0] out_i,
    output logic signed [SAMPLE_W-1:0] out_q,
    output logic        [         3:0] out_side
);

  hdp_sample_if sample ();
  hdp_env_if env_16 ();
  hdp_env_if env_32 ();
  hdp_env_if env_64 ();

  assign sample.data.i = in_i;
  assign sample.data.q = in_q;
  assign sample.side   = in_side;

  hdp_mag #(
      .NODES(16)
  ) u_mag_16 (
      .clk(clk),
      .rst_n(rst_n),
      .in(sample.dst),
      .out(env_16.src)
  );

  hdp_mag #(
      .NODES(32)
  ) u_mag_32 (
      .clk(clk),
      .rst_n(rst_n),
      .in(sample.dst),
      .out(env_32.src)
  );

  hdp_mag #(
      .NODES(64)
  ) u_mag_64 (
      .clk(clk),
      .rst_n(rst_n),
      .in(sample.dst),
      .out(env_64.src)
  );

  assign index_16 = env_16.index;
  assign frac_16  = env_16.frac;
  assign index_32 = env_32.index;
  assign frac_32  = env_32.frac;
  assign index_64 = env_64.index;
  assign frac_64  = env_64.frac;
  assign out_i    = env_64.data.i;
  assign out_q    = env_64.data.q;
  assign out_side = env_64.side;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_copies;  // the 16- and 32-node copies carry the same sample and sideband
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_copies = ^{env_16.data, env_16.side, env_32.data, env_32.side};

endmodule
