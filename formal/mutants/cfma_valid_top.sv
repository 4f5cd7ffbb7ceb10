// The complex FMA with its valid flag as the only output.
module cfma_valid_top
  import hdp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic        conj_a,
    input  hdp_cfloat_t a,
    input  hdp_cfloat_t b,
    input  hdp_cfloat_t c,
    output logic        out_valid
);

  hdp_cfloat_t y;

  hdp_cfma u_cfma (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .conj_a(conj_a),
      .a(a),
      .b(b),
      .c(c),
      .out_valid(out_valid),
      .y(y)
  );

endmodule
