// Basis construction and correlation passes for the least-squares solver.
module hdp_corr
  import hdp_pkg::*;
#(
    parameter int unsigned POLY_ORDER   = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES    = 32
) (
    input logic clk,
    input logic rst_n,

    hdp_stream_if.master stream,
    hdp_pass_if.slave    pass
);

  localparam int unsigned BASIS = POLY_ORDER * MEMORY_DEPTH;
  localparam int unsigned VALUE_W = 18;
  localparam int unsigned FLAGS_W = 5;
  localparam int unsigned STREAM_LEAD = MEMORY_DEPTH_MAX - 1;  // stream index of n = 0
  localparam int unsigned WARM = MEMORY_DEPTH - 1;

  // flag bits travelling with each sample
  localparam int unsigned F_VALID = 0;
  localparam int unsigned F_ACCUMULATE = 1;
  localparam int unsigned F_FIRST = 2;
  localparam int unsigned F_LAST = 3;
  localparam int unsigned F_SLOT = 4;

  // PASS SLOTS
  logic [1:0] slot_busy_q;
  logic [1:0] slot_basis_on_x_q;
  logic [CORR_LANES-1:0][1:0][1:0] slot_op_q;
  logic [CORR_LANES-1:0][1:0][COEF_INDEX_W-1:0] slot_a_q;
  logic [CORR_LANES-1:0][1:0][COEF_INDEX_W-1:0] slot_b_q;
  logic write_slot_q;
  logic read_slot_q;
  logic stream_slot_q;
  logic streaming_q;
  logic [CAP_LEN_W-1:0] remaining_q;  // stream samples still owed to the running pass
  logic stream_sample;
  logic stream_end;
  logic accept;

  // STREAM INPUT
  logic [CAP_LEN_W-1:0] index_q;
  logic [2*VALUE_W-1:0] x_q;
  logic [2*VALUE_W-1:0] r_q;
  logic [2*VALUE_W-1:0] y_q;
  logic [FLAGS_W-1:0] flags_q;

  logic [BASIS-1:0][2*VALUE_W-1:0] psi;
  logic [2*VALUE_W-1:0] basis_x;
  logic [2*VALUE_W-1:0] basis_r;
  logic [2*VALUE_W-1:0] basis_y;
  logic [FLAGS_W-1:0] basis_flags;

  logic [CORR_LANES-1:0] sum_valid;
  logic signed [CORR_LANES-1:0][ACC_W-1:0] sum_re;
  logic signed [CORR_LANES-1:0][ACC_W-1:0] sum_im;
  logic [CORR_LANES-1:0][1:0] sum_shift_re;
  logic [CORR_LANES-1:0] float_valid_re;
  logic [CORR_LANES-1:0] float_valid_im;

  // ACCEPT AND REQUEST
  assign pass.ready = !slot_busy_q[write_slot_q] && !streaming_q;
  assign accept = pass.req && pass.ready;

  // The pass ends on its own sample count as well as on last, so a stream that ends early or late
  // cannot hold the correlator.
  assign stream_sample = streaming_q && !stream.req && stream.valid;
  assign stream_end = stream_sample && (stream.last || (remaining_q == CAP_LEN_W'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      write_slot_q <= 1'b0;
      read_slot_q <= 1'b0;
      stream_slot_q <= 1'b0;
      streaming_q <= 1'b0;
      remaining_q <= '0;
      stream.req <= 1'b0;
    end else begin
      if (accept) begin
        slot_busy_q[write_slot_q] <= 1'b1;
        write_slot_q <= !write_slot_q;
        stream_slot_q <= write_slot_q;
        streaming_q <= 1'b1;
        remaining_q <= pass.count + CAP_LEN_W'(WARM);
        stream.req <= 1'b1;
      end else if (stream.req && stream.ready) begin
        stream.req <= 1'b0;
      end

      if (stream_sample) remaining_q <= remaining_q - 1'b1;
      if (stream_end) streaming_q <= 1'b0;

      if (sum_valid[0]) begin
        slot_busy_q[read_slot_q] <= 1'b0;
        read_slot_q <= !read_slot_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_basis_on_x_q[write_slot_q] <= pass.basis_on_x;
      for (int lane = 0; lane < CORR_LANES; lane++) begin
        slot_op_q[lane][write_slot_q] <= pass.lane[lane].op;
        slot_a_q[lane][write_slot_q]  <= pass.lane[lane].a;
        slot_b_q[lane][write_slot_q]  <= pass.lane[lane].b;
      end
      stream.start <= CAP_ADDR_W'(STREAM_LEAD - WARM);
      stream.count <= pass.count + CAP_LEN_W'(WARM);
    end
  end

  // STREAM SAMPLES
  always_ff @(posedge clk) begin
    x_q <= stream.x_al;
    r_q <= stream.r_al;
    y_q <= stream.y_al;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_q <= '0;
      index_q <= '0;
    end else begin
      flags_q <= '0;
      if (accept) index_q <= '0;
      if (stream_sample) begin
        index_q <= index_q + 1'b1;
        flags_q[F_VALID] <= 1'b1;
        /* verilator lint_off UNSIGNED */  // always true at MEMORY_DEPTH 1, where no sample warms up
        flags_q[F_ACCUMULATE] <= (index_q >= CAP_LEN_W'(WARM));
        /* verilator lint_on UNSIGNED */
        flags_q[F_FIRST] <= (index_q == CAP_LEN_W'(WARM));
        flags_q[F_LAST] <= stream_end;
        flags_q[F_SLOT] <= stream_slot_q;
      end
    end
  end

  // BASIS
  hdp_corr_basis #(
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .VALUE_W(VALUE_W),
      .FLAGS_W(FLAGS_W)
  ) u_basis (
      .clk(clk),
      .rst_n(rst_n),
      .in_basis_on_x(slot_basis_on_x_q[flags_q[F_SLOT]]),
      .in_x(x_q),
      .in_r(r_q),
      .in_y(y_q),
      .in_flags(flags_q),
      .psi(psi),
      .out_x(basis_x),
      .out_r(basis_r),
      .out_y(basis_y),
      .out_flags(basis_flags)
  );

  // LANES AND FLOAT CONVERSION
  for (genvar lane = 0; lane < CORR_LANES; lane++) begin : g_lane
    hdp_corr_lane #(
        .BASIS  (BASIS),
        .VALUE_W(VALUE_W)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .psi(psi),
        .in_x(basis_x),
        .in_r(basis_r),
        .in_y(basis_y),
        .in_valid(basis_flags[F_VALID]),
        .in_accumulate(basis_flags[F_ACCUMULATE]),
        .in_first(basis_flags[F_FIRST]),
        .in_last(basis_flags[F_LAST]),
        .in_slot(basis_flags[F_SLOT]),
        .slot_op(slot_op_q[lane]),
        .slot_a(slot_a_q[lane]),
        .slot_b(slot_b_q[lane]),
        .sum_valid(sum_valid[lane]),
        .sum_re(sum_re[lane]),
        .sum_im(sum_im[lane]),
        .sum_shift_re(sum_shift_re[lane])
    );

    hdp_corr_float u_float_re (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(sum_valid[lane]),
        .in_value(sum_re[lane]),
        .in_shift(sum_shift_re[lane]),
        .out_valid(float_valid_re[lane]),
        .out_value(pass.result[lane].re)
    );

    hdp_corr_float u_float_im (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(sum_valid[lane]),
        .in_value(sum_im[lane]),
        .in_shift(2'd0),
        .out_valid(float_valid_im[lane]),
        .out_value(pass.result[lane].im)
    );
  end

  assign pass.done = &{float_valid_re, float_valid_im};

endmodule
