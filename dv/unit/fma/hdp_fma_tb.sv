// Flat-port harness with one real and one complex fused multiply-add for the unit bench.
module hdp_fma_tb
  import hdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            fma_in_valid,
    input  logic [FP_W-1:0] fma_a,
    input  logic [FP_W-1:0] fma_b,
    input  logic [FP_W-1:0] fma_c,
    output logic            fma_out_valid,
    output logic [FP_W-1:0] fma_y,

    input  logic              cfma_in_valid,
    input  logic              cfma_conj_a,
    input  logic [2*FP_W-1:0] cfma_a,          // {im, re}
    input  logic [2*FP_W-1:0] cfma_b,
    input  logic [2*FP_W-1:0] cfma_c,
    output logic              cfma_out_valid,
    output logic [2*FP_W-1:0] cfma_y
);

  hdp_fma u_fma (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fma_in_valid),
      .a(fma_a),
      .b(fma_b),
      .c(fma_c),
      .out_valid(fma_out_valid),
      .y(fma_y)
  );

  hdp_cfma u_cfma (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cfma_in_valid),
      .conj_a(cfma_conj_a),
      .a(cfma_a),
      .b(cfma_b),
      .c(cfma_c),
      .out_valid(cfma_out_valid),
      .y(cfma_y)
  );

endmodule
