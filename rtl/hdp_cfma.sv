// Complex binary32 multiply-add from two cascaded pairs of fused multiply-adds.
module hdp_cfma
  import hdp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic        conj_a,     // use conj(a)
    input  hdp_cfloat_t a,
    input  hdp_cfloat_t b,
    input  hdp_cfloat_t c,
    output logic        out_valid,
    output hdp_cfloat_t y
);

  // FIRST PAIR
  logic first_valid;
  logic first_im_valid;
  logic [FP_W-1:0] partial_re;
  logic [FP_W-1:0] partial_im;

  hdp_fma u_fma_re_first (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .a(a.re),
      .b(b.re),
      .c(c.re),
      .out_valid(first_valid),
      .y(partial_re)
  );

  hdp_fma u_fma_im_first (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .a(a.re),
      .b(b.im),
      .c(c.im),
      .out_valid(first_im_valid),
      .y(partial_im)
  );

  // OPERAND DELAY
  logic [LAT_FMA-1:0][FP_W-1:0] a_im_pipe;
  logic [LAT_FMA-1:0][FP_W-1:0] b_re_pipe;
  logic [LAT_FMA-1:0][FP_W-1:0] b_im_pipe;
  logic [LAT_FMA-1:0] conj_pipe;

  always_ff @(posedge clk) begin
    a_im_pipe <= {a_im_pipe[LAT_FMA-2:0], a.im};
    b_re_pipe <= {b_re_pipe[LAT_FMA-2:0], b.re};
    b_im_pipe <= {b_im_pipe[LAT_FMA-2:0], b.im};
    conj_pipe <= {conj_pipe[LAT_FMA-2:0], conj_a};
  end

  // SECOND PAIR
  // Flipping the sign bit negates exactly, NaN included.
  logic conj_late;
  logic [FP_W-1:0] a_im_late;
  logic [FP_W-1:0] a_im_re_term;
  logic [FP_W-1:0] a_im_im_term;
  logic second_re_valid;
  logic second_im_valid;

  assign conj_late = conj_pipe[LAT_FMA-1];
  assign a_im_late = a_im_pipe[LAT_FMA-1];
  assign a_im_re_term = {~conj_late ^ a_im_late[FP_W-1], a_im_late[FP_W-2:0]};
  assign a_im_im_term = {conj_late ^ a_im_late[FP_W-1], a_im_late[FP_W-2:0]};

  hdp_fma u_fma_re_second (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(first_valid),
      .a(a_im_re_term),
      .b(b_im_pipe[LAT_FMA-1]),
      .c(partial_re),
      .out_valid(second_re_valid),
      .y(y.re)
  );

  hdp_fma u_fma_im_second (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(first_im_valid),
      .a(a_im_im_term),
      .b(b_re_pipe[LAT_FMA-1]),
      .c(partial_im),
      .out_valid(second_im_valid),
      .y(y.im)
  );

  assign out_valid = second_re_valid && second_im_valid;

endmodule
