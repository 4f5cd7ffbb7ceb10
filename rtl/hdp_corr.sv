// Basis construction, correlation passes and LMS sample passes for the least-squares solver.
module hdp_corr
  import hdp_pkg::*;
#(
    parameter int unsigned POLY_ORDER   = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES    = 32,
    /* verilator lint_off UNUSEDPARAM */  // the basis has no cross columns yet
    parameter int unsigned CROSS_TERMS  = 2
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    hdp_cfg_if.unit      cfg,
    hdp_stream_if.master stream,
    hdp_pass_if.slave    pass
);

  localparam int unsigned BASIS = POLY_ORDER * MEMORY_DEPTH;
  localparam int unsigned VALUE_W = 18;
  localparam int unsigned FLAGS_W = 5;
  localparam int unsigned STREAM_LEAD = MEMORY_DEPTH_MAX - 1;  // stream index of n = 0
  localparam int unsigned WARM = MEMORY_DEPTH - 1;
  localparam int unsigned LMS_LATENCY = 1 + LAT_MAG;  // stream sample to push
  localparam int signed SAMPLE_MAX = 32767;
  localparam int signed SAMPLE_MIN = -32768;
  localparam int unsigned ENERGY_W = 2 * VALUE_W;  // xi^2 + xq^2 of an 18-bit sample
  localparam int unsigned PEAK_REACH = 2;  // samples left out on each side of a peak
  localparam int unsigned DROP_DELAY = 3 + PEAK_REACH + 1;  // flags_q to drop_q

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
  logic stream_lms_q;  // the pass on the stream is an LMS pass
  logic [CAP_LEN_W-1:0] remaining_q;  // stream samples still owed to the running pass
  logic stream_sample;
  logic stream_end;
  logic corr_sample;
  logic lms_sample;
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
  hdp_cfloat_t [CORR_LANES-1:0] float_result;
  logic corr_done;

  // EP PEAKS
  typedef logic signed [2*VALUE_W-1:0] square_t;

  logic [SAMPLE_W-1:0] peak_limit_q;
  logic [2*SAMPLE_W-1:0] peak_square_q;
  logic peak_off_q;
  logic [1:0] counted_q;  // an accumulated sample, by peak stage
  square_t square_i_q;
  square_t square_q_q;
  logic [ENERGY_W-1:0] energy_q;
  logic peak_q;
  logic [2*PEAK_REACH-1:0] peak_history_q;
  logic drop_q;
  logic basis_drop;

  // LMS SAMPLES
  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [LMS_ERROR_W-1:0] error_t;

  typedef struct packed {
    value_t q;
    value_t i;
  } cvalue_t;

  typedef struct packed {
    value_t x_q;
    value_t x_i;
    error_t e_q;
    error_t e_i;
  } lms_value_t;

  function automatic logic signed [SAMPLE_W-1:0] saturate_sample(input value_t value);
    if (value > value_t'(SAMPLE_MAX)) return SAMPLE_W'(SAMPLE_MAX);
    if (value < value_t'(SAMPLE_MIN)) return SAMPLE_W'(SAMPLE_MIN);
    return value[SAMPLE_W-1:0];
  endfunction

  hdp_sample_if lms_mag_in ();
  hdp_env_if lms_mag_out ();

  cvalue_t x_value;
  cvalue_t y_value;
  logic [LMS_LATENCY-1:0] lms_valid_q;
  logic [LMS_LATENCY-1:0] lms_last_q;
  lms_value_t lms_value_q[LMS_LATENCY-1];
  logic lms_done_q;

  // ACCEPT AND REQUEST
  assign pass.ready = !slot_busy_q[write_slot_q] && !streaming_q;
  assign accept = pass.req && pass.ready;

  // The pass ends on its own sample count as well as on last, so a stream that ends early or late
  // cannot hold the correlator.
  assign stream_sample = streaming_q && !stream.req && stream.valid;
  assign stream_end = stream_sample && (stream.last || (remaining_q == CAP_LEN_W'(1)));
  assign corr_sample = stream_sample && !stream_lms_q;
  assign lms_sample = stream_sample && stream_lms_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      write_slot_q <= 1'b0;
      read_slot_q <= 1'b0;
      stream_slot_q <= 1'b0;
      streaming_q <= 1'b0;
      stream_lms_q <= 1'b0;
      remaining_q <= '0;
      stream.req <= 1'b0;
    end else begin
      if (accept) begin
        slot_busy_q[write_slot_q] <= 1'b1;
        write_slot_q <= !write_slot_q;
        stream_slot_q <= write_slot_q;
        streaming_q <= 1'b1;
        stream_lms_q <= pass.lms;
        remaining_q <= pass.lms ? pass.count : pass.count + CAP_LEN_W'(WARM);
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

      // An LMS pass holds its slot until done, so that no more than two passes are ever in flight.
      if (lms_done_q) begin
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
      if (pass.lms) begin
        stream.start <= CAP_ADDR_W'(pass.first + CAP_LEN_W'(STREAM_LEAD));
        stream.count <= pass.count;
      end else begin
        stream.start <= CAP_ADDR_W'(STREAM_LEAD - WARM);
        stream.count <= pass.count + CAP_LEN_W'(WARM);
      end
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
      if (corr_sample) begin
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

  // EP PEAK LIMIT
  // EP_PEAK at or above full scale turns the window off, even for an x_al beyond full scale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_limit_q <= '0;
      peak_square_q <= '0;
      peak_off_q <= 1'b0;
    end else begin
      peak_limit_q <= cfg.glob.ep_peak;
      peak_square_q <= peak_limit_q * peak_limit_q;
      peak_off_q <= peak_limit_q[SAMPLE_W-1];
    end
  end

  // EP PEAK DETECTION
  always_ff @(posedge clk) begin
    square_i_q <= square_t'(x_value.i) * square_t'(x_value.i);
    square_q_q <= square_t'(x_value.q) * square_t'(x_value.q);
    energy_q   <= ENERGY_W'($unsigned(square_i_q)) + ENERGY_W'($unsigned(square_q_q));
  end

  // The window runs in cycles, not samples. This holds because the samples of a correlation pass
  // arrive back to back and passes are far apart, which the bound checker asserts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_q <= '0;
      peak_q <= 1'b0;
      peak_history_q <= '0;
      drop_q <= 1'b0;
    end else begin
      counted_q <= {counted_q[0], flags_q[F_VALID] && flags_q[F_ACCUMULATE]};
      peak_q <= counted_q[1] && !peak_off_q && (energy_q > ENERGY_W'(peak_square_q));
      peak_history_q <= {peak_history_q[2*PEAK_REACH-2:0], peak_q};
      drop_q <= peak_q || (|peak_history_q);
    end
  end

  // BASIS
  hdp_corr_basis #(
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .VALUE_W(VALUE_W),
      .FLAGS_W(FLAGS_W),
      .DROP_DELAY(DROP_DELAY)
  ) u_basis (
      .clk(clk),
      .rst_n(rst_n),
      .in_basis_on_x(slot_basis_on_x_q[flags_q[F_SLOT]]),
      .in_x(x_q),
      .in_r(r_q),
      .in_y(y_q),
      .in_flags(flags_q),
      .in_drop(drop_q),
      .psi(psi),
      .out_x(basis_x),
      .out_r(basis_r),
      .out_y(basis_y),
      .out_flags(basis_flags),
      .out_drop(basis_drop)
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
        .in_drop(basis_drop),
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
        .out_value(float_result[lane].re)
    );

    hdp_corr_float u_float_im (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(sum_valid[lane]),
        .in_value(sum_im[lane]),
        .in_shift(2'd0),
        .out_valid(float_valid_im[lane]),
        .out_value(float_result[lane].im)
    );
  end

  // LMS PUSH PIPELINE
  // x_al and e = x_al - y~ wait beside hdp_mag, which indexes x_al as the gain table would.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lms_valid_q <= '0;
      lms_last_q  <= '0;
      lms_done_q  <= 1'b0;
    end else begin
      lms_valid_q <= {lms_valid_q[LMS_LATENCY-2:0], lms_sample};
      lms_last_q  <= {lms_last_q[LMS_LATENCY-2:0], lms_sample && stream_end};
      lms_done_q  <= lms_valid_q[LMS_LATENCY-1] && lms_last_q[LMS_LATENCY-1];
    end
  end

  assign x_value = cvalue_t'(x_q);
  assign y_value = cvalue_t'(y_q);

  always_ff @(posedge clk) begin
    lms_value_q[0] <= '{
        x_q: x_value.q,
        x_i: x_value.i,
        e_q: error_t'(x_value.q) - error_t'(y_value.q),
        e_i: error_t'(x_value.i) - error_t'(y_value.i)
    };
    for (int stage = 1; stage < LMS_LATENCY - 1; stage++) begin
      lms_value_q[stage] <= lms_value_q[stage-1];
    end
  end

  assign lms_mag_in.data = '{q: saturate_sample(x_value.q), i: saturate_sample(x_value.i)};
  assign lms_mag_in.side = '0;

  hdp_mag #(
      .NODES(LUT_NODES)
  ) u_lms_mag (
      .clk(clk),
      .rst_n(rst_n),
      .in(lms_mag_in.dst),
      .out(lms_mag_out.src)
  );

  assign pass.sample_valid = lms_valid_q[LMS_LATENCY-1];
  assign pass.sample = '{
          x_q: lms_value_q[LMS_LATENCY-2].x_q,
          x_i: lms_value_q[LMS_LATENCY-2].x_i,
          e_q: lms_value_q[LMS_LATENCY-2].e_q,
          e_i: lms_value_q[LMS_LATENCY-2].e_i,
          node: lms_mag_out.index,
          frac: lms_mag_out.frac
      };

  // DONE AND RESULTS
  assign corr_done = &{float_valid_re, float_valid_im};
  assign pass.done = corr_done || lms_done_q;
  assign pass.result = lms_done_q ? '0 : float_result;

endmodule
