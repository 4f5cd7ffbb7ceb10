// Delay, fraction and gain of the captured buffer, and the aligned stream for the correlator.
module hdp_align
  import hdp_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // the channel comes with the job
    parameter int unsigned NUM_CHANNELS = 4,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 2
) (
    input logic clk,
    input logic rst_n,

    hdp_cfg_if.unit      cfg,
    hdp_job_if.engine    job,
    hdp_capmem_if.master capmem,
    hdp_tbl_wr_if.dst    tbl_wr,
    hdp_stream_if.slave  stream
);

  // Later states are appended, so that the encoding of the earlier ones stays as the benches see it.
  typedef enum logic [4:0] {
    AL_IDLE,
    AL_SEARCH,
    AL_FINISH,
    AL_VERDICT,
    AL_FRACTION,
    AL_WEIGHTS,
    AL_GAIN_READ,
    AL_GAIN_WAIT,
    AL_GAIN_RE,
    AL_GAIN_IM,
    AL_STREAM,
    AL_PROBE_LOAD,
    AL_PROBE_RESIDUAL,
    AL_VERTEX,
    AL_VERTEX_SHIFT,
    AL_VERTEX_SCALE,
    AL_OFFSET,
    AL_ROUND
  } align_state_e;

  typedef enum logic [1:0] {
    PROBE_MINUS,
    PROBE_CENTRE,
    PROBE_PLUS,
    PROBE_FINAL
  } probe_e;

  // The lags of the cross terms reach three samples further back, so a cross-term build moves the
  // analysis region and the stream index of n = 0 up by three.
  localparam int unsigned XTERM_BACK = CROSS_TERMS > 0 ? XTERM_LAG_MAX : 0;
  localparam int unsigned A0 = ALIGN_LAGS + (FARROW_TAPS - 1) + XTERM_BACK;  // first analysis word
  localparam int unsigned STREAM_LEAD = MEMORY_DEPTH_MAX - 1 + XTERM_BACK;
  localparam int unsigned LAT_REPLICA = lat_mpoly(CROSS_TERMS);
  localparam int unsigned WARM = 8;  // replica and filter history before the first sample
  localparam int unsigned LAGS = ALIGN_LAGS_PER_PASS;
  localparam int unsigned COV_W = 58;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned GAIN_FRAC_SHIFT = 10;
  localparam int unsigned MU_MAX = 128;
  localparam int unsigned PROBE_STEP = 32;  // fraction probes at the round centre and +-1/8 sample
  localparam int unsigned CENTRE_MAX = 128;  // keeps every probe within the Farrow range
  localparam int unsigned ROUNDS = 5;
  localparam int unsigned RESID_W = 88;
  localparam int unsigned VERTEX_W = RESID_W + 2;
  localparam int unsigned VERTEX_KEEP = 58;  // bits of the vertex quotient operands
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned COUNT_W = CAP_LEN_W + 1;
  localparam longint THIRD_Q16 = 10923;  // 2^16 / 6 rounded
  localparam int unsigned READ_LATENCY = 2;  // capture memory read port, req to rvalid
  localparam int unsigned STREAM_W = 18;
  localparam int unsigned DRAIN = 8;

  typedef logic signed [CAP_ADDR_W+1:0] address_t;

  align_state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic [CHANNEL_W-1:0] channel_q;
  logic aligned_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [6:0] win_q;
  logic [CAP_LEN_W-1:0] corr_len_q;
  logic [CAP_LEN_W-1:0] length_q;
  logic [7:0] seq_q;

  // read sequencer
  logic [COUNT_W-1:0] read_index_q;
  logic [COUNT_W-1:0] read_total_q;
  address_t ref_base_q;
  address_t obs_base_q;
  logic [COUNT_W-1:0] output_from_q;  // first read index whose sample leaves
  logic reading_q;
  logic search_reads_q;
  logic gain_reads_q;
  logic peak_reads_q;  // the final gain pass, which leaves out the samples around peaks
  logic [READ_LATENCY-1:0] flag_search_q;
  logic [READ_LATENCY-1:0] flag_gain_q;
  logic [READ_LATENCY-1:0] flag_peaks_q;
  logic [READ_LATENCY-1:0] flag_output_q;
  logic [READ_LATENCY-1:0] flag_first_q;
  logic [READ_LATENCY-1:0] flag_last_q;
  logic read_last;
  logic [DRAIN-1:0] drain_q;  // reads still in the memory and search pipelines

  // search
  logic signed [7:0] pass_lag_q;  // first lag of the next bank the peak takes
  logic [7:0] lags_left_q;
  logic signed [7:0] read_lag_q;  // first lag of the next pass to read
  logic [7:0] read_left_q;
  logic [1:0] outstanding_q;  // passes read or being read, not yet taken by the peak
  logic issue_pass;
  logic sums_pending_q;
  logic search_sums_valid;
  logic [27:0] sum_x;
  logic [42:0] sum_xx;
  logic [LAGS-1:0][27:0] sum_y;
  logic [LAGS-1:0][42:0] sum_yy;
  logic [LAGS-1:0][42:0] sum_xy;
  logic peak_ready;
  logic peak_load;
  logic peak_finish;
  logic peak_valid;
  logic peak_ok;
  logic signed [7:0] peak_lag;
  logic signed [COV_W-1:0] cov_minus;
  logic signed [COV_W-1:0] cov_zero;
  logic signed [COV_W-1:0] cov_plus;

  // fraction probes
  probe_e probe_q;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic signed [9:0] coarse_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [9:0] centre_q;  // centre of the probe round
  logic [2:0] round_q;
  logic signed [9:0] next_centre;
  logic repeat_round;
  logic signed [9:0] fraction_q;  // fraction of the weights, the final mu after the job
  logic [RESID_W-1:0] residual_q[3];
  logic probe_load;
  logic probe_valid;
  logic [RESID_W-1:0] probe_residual;
  logic signed [VERTEX_W-1:0] vertex_num_q;
  logic signed [VERTEX_W-1:0] vertex_den_q;
  logic [VERTEX_W-1:0] vertex_num_abs;
  logic [SHIFT_W-1:0] vertex_shift_q;
  logic [VERTEX_KEEP-1:0] scaled_num_q;
  logic [VERTEX_KEEP-1:0] scaled_den_q;
  logic signed [6:0] offset;
  logic signed [9:0] coarse_magnitude;
  logic signed [9:0] coarse_fraction;

  // divider
  logic div_start;
  logic [71:0] div_numerator;
  logic [63:0] div_denominator;
  logic div_done;
  logic [16:0] div_quotient;
  logic div_busy_q;
  logic negative_q;

  // stored alignment
  logic signed [7:0] lag_q;
  logic base_shift_q;  // base b = n + 1 for a negative fraction
  logic [8:0] u_q;
  logic [3:0][17:0] weight_q;
  logic signed [GAIN_W-1:0] gain_re_q;
  logic signed [GAIN_W-1:0] gain_im_q;
  logic [2:0] weight_step_q;
  logic signed [COV_W+1:0] numerator_q;
  logic signed [COV_W+2:0] denominator_q;
  logic signed [31:0] t_m1_q;
  logic signed [31:0] t_0_q;
  logic signed [31:0] t_1_q;
  logic signed [31:0] t_2_q;
  logic signed [31:0] pair_q[4];

  // gain sums
  logic gain_sums_valid;
  logic signed [45:0] sum_c_re;
  logic signed [45:0] sum_c_im;
  logic [39:0] sum_e;
  logic [47:0] sum_s;

  logic accept;
  logic job_running;  // an ALIGN job, not a stream
  logic buffer_ok;
  logic [CAP_LEN_W-1:0] corr_len;
  logic signed [COV_W+1:0] cov_difference;
  logic signed [COV_W+2:0] cov_curvature;
  logic [COV_W+1:0] numerator_abs;
  logic [45:0] c_re_abs;
  logic [45:0] c_im_abs;
  logic signed [31:0] u_wide;

  // JOB ACCEPTANCE
  // A job waits until the reads of an aborted job have left the search pipeline.
  assign job.ready = (state_q == AL_IDLE) && !stream.req && (drain_q == '0);
  assign accept = job.req && job.ready;
  assign job_running = (state_q != AL_IDLE) && (state_q != AL_STREAM);

  // A stream counts as busy because it reads the capture memories for the solver.
  assign job.busy = (state_q != AL_IDLE);
  assign job.ep = FLOAT_ZERO;
  assign job.ep_rose = 1'b0;
  assign job.ep_close = 1'b0;

  assign buffer_ok = capmem.buf_valid && (capmem.buf_channel == job.job.channel);
  assign corr_len = (cfg.glob.align_corr_len == '0 ||
                     cfg.glob.align_corr_len > capmem.buf_len) ?
                    capmem.buf_len : cfg.glob.align_corr_len;

  // READ SEQUENCER
  assign read_last = reading_q && (read_index_q == read_total_q - 1'b1);
  assign capmem.req = reading_q;
  assign capmem.ref_addr = CAP_ADDR_W'(ref_base_q + address_t'(read_index_q));
  assign capmem.obs_addr = CAP_ADDR_W'(obs_base_q + address_t'(read_index_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_search_q <= '0;
      flag_gain_q   <= '0;
      flag_peaks_q  <= '0;
      flag_output_q <= '0;
      flag_first_q  <= '0;
      flag_last_q   <= '0;
      drain_q       <= '0;
    end else begin
      drain_q       <= {drain_q[DRAIN-2:0], reading_q};
      flag_search_q <= {flag_search_q[0], reading_q && search_reads_q};
      flag_gain_q   <= {flag_gain_q[0], reading_q && gain_reads_q};
      flag_peaks_q  <= {flag_peaks_q[0], reading_q && peak_reads_q};
      flag_output_q <= {flag_output_q[0], reading_q && read_index_q >= output_from_q};
      flag_first_q  <= {flag_first_q[0], reading_q && read_index_q == output_from_q};
      flag_last_q   <= {flag_last_q[0], read_last};
    end
  end

  // SEARCH
  hdp_align_search #(
      .LAGS(LAGS)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(capmem.rvalid && flag_search_q[1]),
      .in_accumulate(flag_output_q[1]),
      .in_first(flag_first_q[1]),
      .in_last(flag_last_q[1]),
      .in_ref(capmem.ref_data),
      .in_obs(capmem.obs_data),
      .sums_valid(search_sums_valid),
      .sum_x(sum_x),
      .sum_xx(sum_xx),
      .sum_y(sum_y),
      .sum_yy(sum_yy),
      .sum_xy(sum_xy)
  );

  hdp_align_peak #(
      .LAGS(LAGS),
      .COV_W(COV_W),
      .RESID_W(RESID_W)
  ) u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .clear(accept),
      .corr_len(corr_len_q),
      .win(win_q),
      .min_peak(cfg.glob.align_min_peak),
      .ready(peak_ready),
      .load(peak_load),
      .first_lag(pass_lag_q),
      .lag_count(lags_left_q > 8'(LAGS) ? 4'(LAGS) : 4'(lags_left_q)),
      .sum_x(sum_x),
      .sum_xx(sum_xx),
      .sum_y(sum_y),
      .sum_yy(sum_yy),
      .sum_xy(sum_xy),
      .finish(peak_finish),
      .result_valid(peak_valid),
      .result_ok(peak_ok),
      .best_lag(peak_lag),
      .cov_minus(cov_minus),
      .cov_zero(cov_zero),
      .cov_plus(cov_plus),
      .probe_load(probe_load),
      .probe_s(sum_s),
      .probe_e(sum_e),
      .probe_c_re(sum_c_re),
      .probe_c_im(sum_c_im),
      .probe_valid(probe_valid),
      .probe_residual(probe_residual)
  );

  assign peak_load = (state_q == AL_SEARCH) && sums_pending_q && peak_ready;

  // A pass may start right behind the previous one only while the peak is idle, because the
  // peak then takes the previous sums before the new pass overwrites them.
  assign issue_pass = (state_q == AL_SEARCH) && (read_left_q != '0) &&
                      ((outstanding_q == 2'd0) ||
                       (outstanding_q == 2'd1 && read_last && search_reads_q && peak_ready &&
                        !sums_pending_q));
  assign peak_finish = (state_q == AL_FINISH) && peak_ready;
  assign probe_load = (state_q == AL_PROBE_LOAD) && peak_ready;

  // FRACTION REFINEMENT
  // The residual S E - |C|^2 of a probe is E times the squared error left after the best complex
  // gain, so its parabola through the three probes has its vertex at the best fraction. The
  // operands are cut to VERTEX_KEEP bits by one common shift to fit the shared divider.
  assign vertex_num_abs = vertex_num_q < 0 ? -vertex_num_q : vertex_num_q;

  function automatic logic [SHIFT_W-1:0] vertex_length(input logic [VERTEX_W-1:0] value);
    vertex_length = '0;
    for (int i = 0; i < VERTEX_W; i++) begin
      if (value[i]) vertex_length = SHIFT_W'(i + 1);
    end
  endfunction

  // ROUND REPEAT
  always_comb begin
    next_centre = fraction_q;
    if (fraction_q > $signed(10'(CENTRE_MAX))) next_centre = 10'(CENTRE_MAX);
    if (fraction_q < -$signed(10'(CENTRE_MAX))) next_centre = -10'(CENTRE_MAX);
  end

  assign repeat_round = (fraction_q == centre_q - 10'(PROBE_STEP) ||
                         fraction_q == centre_q + 10'(PROBE_STEP)) &&
                        next_centre != centre_q && round_q != 3'(ROUNDS - 1);

  assign offset = (div_quotient >= 17'(PROBE_STEP)) ? 7'(PROBE_STEP) : 7'(div_quotient);
  assign coarse_magnitude = (div_quotient >= 17'(MU_MAX)) ? 10'(MU_MAX) : 10'(div_quotient);
  assign coarse_fraction = negative_q ? -coarse_magnitude : coarse_magnitude;

  // DIVIDER
  assign cov_difference = (COV_W + 2)'(cov_plus) - (COV_W + 2)'(cov_minus);
  assign cov_curvature = ((COV_W + 3)'(cov_zero) <<< 2) - ((COV_W + 3)'(cov_minus) <<< 1) -
                         ((COV_W + 3)'(cov_plus) <<< 1);

  hdp_align_div #(
      .NUM_W(72),
      .DEN_W(64),
      .QUOTIENT_W(17)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .numerator(div_numerator),
      .denominator(div_denominator),
      .done(div_done),
      .quotient(div_quotient)
  );

  assign div_start = !div_busy_q && !div_done &&
                     (state_q inside {AL_FRACTION, AL_OFFSET, AL_GAIN_RE, AL_GAIN_IM});

  assign numerator_abs = numerator_q < 0 ? -numerator_q : numerator_q;
  assign c_re_abs = sum_c_re < 0 ? -sum_c_re : sum_c_re;
  assign c_im_abs = sum_c_im < 0 ? -sum_c_im : sum_c_im;

  always_comb begin
    div_numerator   = '0;
    div_denominator = 64'd1;
    case (state_q)
      AL_FRACTION: begin
        div_numerator   = 72'(numerator_abs) << 8;
        div_denominator = 64'(denominator_q);
      end
      AL_OFFSET: begin
        div_numerator   = (72'(scaled_num_q) << $clog2(PROBE_STEP)) + 72'(scaled_den_q);
        div_denominator = 64'(scaled_den_q) << 1;
      end
      // The gain quotient is rounded, because a truncated gain added about 5% to the EP of a
      // converged channel.
      AL_GAIN_RE: begin
        div_numerator   = (72'(c_re_abs) << (GAIN_FRAC_SHIFT + 1)) + 72'(sum_e);
        div_denominator = 64'(sum_e) << 1;
      end
      AL_GAIN_IM: begin
        div_numerator   = (72'(c_im_abs) << (GAIN_FRAC_SHIFT + 1)) + 72'(sum_e);
        div_denominator = 64'(sum_e) << 1;
      end
      default: ;
    endcase
  end

  // STREAM REQUESTS
  assign stream.ready = (state_q == AL_IDLE) && !job.req;

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= AL_IDLE;
      job.done <= 1'b0;
      job.status <= ST_OK;
      reading_q <= 1'b0;
      search_reads_q <= 1'b0;
      gain_reads_q <= 1'b0;
      peak_reads_q <= 1'b0;
      sums_pending_q <= 1'b0;
      outstanding_q <= '0;
      div_busy_q <= 1'b0;
      aligned_q <= 1'b0;
      seq_q <= '0;
      round_q <= '0;
    end else begin
      job.done <= 1'b0;
      if (div_start) div_busy_q <= 1'b1;
      if (div_done) div_busy_q <= 1'b0;
      if (search_sums_valid) sums_pending_q <= 1'b1;
      if (peak_load) sums_pending_q <= 1'b0;
      if (issue_pass && !peak_load) outstanding_q <= outstanding_q + 1'b1;
      if (peak_load && !issue_pass) outstanding_q <= outstanding_q - 1'b1;
      if (capmem.buf_seq != seq_q) aligned_q <= 1'b0;
      seq_q <= capmem.buf_seq;

      if (reading_q) begin
        read_index_q <= read_index_q + 1'b1;
        if (read_last) reading_q <= 1'b0;
      end

      case (state_q)
        AL_IDLE: begin
          if (accept) begin
            channel_q <= job.job.channel;
            win_q <= job.job.win;
            corr_len_q <= corr_len;
            length_q <= capmem.buf_len;
            aligned_q <= 1'b0;
            if (!buffer_ok) begin
              job.done   <= 1'b1;
              job.status <= ST_NO_CAPTURE;
            end else begin
              pass_lag_q <= -$signed({1'b0, job.job.win}) - 8'sd1;
              lags_left_q <= 8'(2 * job.job.win + 3);
              read_lag_q <= -$signed({1'b0, job.job.win}) - 8'sd1;
              read_left_q <= 8'(2 * job.job.win + 3);
              outstanding_q <= '0;
              sums_pending_q <= 1'b0;
              state_q <= AL_SEARCH;
            end
          end else if (stream.req) begin
            // n0 = start - STREAM_LEAD, newest filter tap x(n0 - k0 + 1)
            reading_q <= 1'b1;
            search_reads_q <= 1'b0;
            gain_reads_q <= 1'b0;
            peak_reads_q <= 1'b0;
            read_index_q <= '0;
            read_total_q <= COUNT_W'(stream.count) + COUNT_W'(WARM + LAT_REPLICA);
            output_from_q <= COUNT_W'(WARM + LAT_REPLICA);
            ref_base_q <= address_t'(A0) + address_t'(stream.start) - address_t'(STREAM_LEAD) +
                          address_t'(base_shift_q) + 1 - address_t'(WARM);
            obs_base_q <= address_t'(A0) + address_t'(stream.start) - address_t'(STREAM_LEAD) +
                          address_t'(lag_q) - address_t'(WARM + LAT_REPLICA);
            state_q <= AL_STREAM;
          end
        end

        AL_STREAM: if (!reading_q) state_q <= AL_IDLE;

        AL_SEARCH: begin
          if (issue_pass) begin
            reading_q <= 1'b1;
            search_reads_q <= 1'b1;
            gain_reads_q <= 1'b0;
            peak_reads_q <= 1'b0;
            read_index_q <= '0;
            read_total_q <= COUNT_W'(corr_len_q) + COUNT_W'(LAGS - 1);
            output_from_q <= COUNT_W'(LAGS - 1);
            ref_base_q <= address_t'(A0) - address_t'(LAGS - 1);
            obs_base_q <= address_t'(A0) + address_t'(read_lag_q);
            read_lag_q <= read_lag_q + 8'(LAGS);
            read_left_q <= (read_left_q > 8'(LAGS)) ? read_left_q - 8'(LAGS) : '0;
          end
          if (peak_load) begin
            pass_lag_q <= pass_lag_q + 8'(LAGS);
            if (lags_left_q > 8'(LAGS)) begin
              lags_left_q <= lags_left_q - 8'(LAGS);
            end else begin
              lags_left_q <= '0;
              state_q <= AL_FINISH;
            end
          end
        end

        AL_FINISH: if (peak_finish) state_q <= AL_VERDICT;

        AL_VERDICT: begin
          if (peak_valid) begin
            lag_q <= peak_lag;
            numerator_q <= cov_difference;
            denominator_q <= cov_curvature;
            negative_q <= cov_difference < 0;
            if (!peak_ok) begin
              job.done <= 1'b1;
              job.status <= ST_ALIGN_RANGE;
              state_q <= AL_IDLE;
            end else if (cov_curvature <= 0) begin
              coarse_q <= '0;
              centre_q <= '0;
              round_q <= '0;
              fraction_q <= -10'(PROBE_STEP);
              probe_q <= PROBE_MINUS;
              state_q <= AL_WEIGHTS;
              weight_step_q <= '0;
            end else begin
              state_q <= AL_FRACTION;
            end
          end
        end

        AL_FRACTION: begin
          if (div_done) begin
            coarse_q <= coarse_fraction;
            centre_q <= coarse_fraction;
            round_q <= '0;
            fraction_q <= coarse_fraction - 10'(PROBE_STEP);
            probe_q <= PROBE_MINUS;
            weight_step_q <= '0;
            state_q <= AL_WEIGHTS;
          end
        end

        // The probes run over the correlation length and sum every sample. The final gain pass
        // runs over the whole capture and leaves out the samples that EP leaves out.
        AL_WEIGHTS: begin
          weight_step_q <= weight_step_q + 1'b1;
          if (weight_step_q == 3'd4) begin
            reading_q <= 1'b1;
            search_reads_q <= 1'b0;
            gain_reads_q <= 1'b1;
            peak_reads_q <= probe_q == PROBE_FINAL;
            read_index_q <= '0;
            read_total_q <= (probe_q == PROBE_FINAL ? COUNT_W'(length_q) : COUNT_W'(corr_len_q)) +
                            COUNT_W'(WARM + LAT_REPLICA);
            output_from_q <= COUNT_W'(WARM + LAT_REPLICA);
            ref_base_q <= address_t'(A0) + address_t'(base_shift_q) + 1 - address_t'(WARM);
            obs_base_q <= address_t'(A0) + address_t'(lag_q) - address_t'(WARM + LAT_REPLICA);
            state_q <= AL_GAIN_WAIT;
          end
        end

        AL_PROBE_LOAD: if (probe_load) state_q <= AL_PROBE_RESIDUAL;

        AL_PROBE_RESIDUAL: begin
          if (probe_valid) begin
            residual_q[probe_q] <= probe_residual;
            weight_step_q <= '0;
            if (probe_q == PROBE_PLUS) begin
              state_q <= AL_VERTEX;
            end else begin
              probe_q <= probe_e'(probe_q + 1'b1);
              fraction_q <= fraction_q + 10'(PROBE_STEP);
              state_q <= AL_WEIGHTS;
            end
          end
        end

        AL_VERTEX: begin
          vertex_num_q <= VERTEX_W'(residual_q[PROBE_MINUS]) - VERTEX_W'(residual_q[PROBE_PLUS]);
          vertex_den_q <= VERTEX_W'(residual_q[PROBE_MINUS]) + VERTEX_W'(residual_q[PROBE_PLUS]) -
                          (VERTEX_W'(residual_q[PROBE_CENTRE]) << 1);
          state_q <= AL_VERTEX_SHIFT;
        end

        AL_VERTEX_SHIFT: begin
          if (vertex_length(vertex_num_abs | vertex_den_q) > SHIFT_W'(VERTEX_KEEP)) begin
            vertex_shift_q <= vertex_length(vertex_num_abs | vertex_den_q) - SHIFT_W'(VERTEX_KEEP);
          end else begin
            vertex_shift_q <= '0;
          end
          state_q <= AL_VERTEX_SCALE;
        end

        // Without curvature the probe of least residual wins, the centre on a tie.
        AL_VERTEX_SCALE: begin
          scaled_num_q <= VERTEX_KEEP'(vertex_num_abs >> vertex_shift_q);
          scaled_den_q <= VERTEX_KEEP'(vertex_den_q >>> vertex_shift_q);
          negative_q <= vertex_num_q < 0;
          if (vertex_den_q <= 0) begin
            if (residual_q[PROBE_CENTRE] <= residual_q[PROBE_MINUS] &&
                residual_q[PROBE_CENTRE] <= residual_q[PROBE_PLUS]) begin
              fraction_q <= centre_q;
            end else if (residual_q[PROBE_MINUS] <= residual_q[PROBE_PLUS]) begin
              fraction_q <= centre_q - 10'(PROBE_STEP);
            end else begin
              fraction_q <= centre_q + 10'(PROBE_STEP);
            end
            state_q <= AL_ROUND;
          end else if ((vertex_den_q >>> vertex_shift_q) == 0) begin
            fraction_q <= vertex_num_q < 0 ? centre_q - 10'(PROBE_STEP) : centre_q + 10'(PROBE_STEP);
            state_q <= AL_ROUND;
          end else begin
            state_q <= AL_OFFSET;
          end
        end

        AL_OFFSET: begin
          if (div_done) begin
            fraction_q <= negative_q ? centre_q - 10'(offset) : centre_q + 10'(offset);
            state_q <= AL_ROUND;
          end
        end

        // A fraction on an outer probe may have its minimum beyond it, so the round is repeated
        // around it, unless the centre is already at the edge or the rounds are used up.
        AL_ROUND: begin
          state_q <= AL_WEIGHTS;
          if (repeat_round) begin
            centre_q <= next_centre;
            fraction_q <= next_centre - 10'(PROBE_STEP);
            round_q <= round_q + 1'b1;
            probe_q <= PROBE_MINUS;
          end else begin
            probe_q <= PROBE_FINAL;
          end
        end

        AL_GAIN_WAIT: begin
          if (gain_sums_valid && probe_q != PROBE_FINAL) begin
            state_q <= AL_PROBE_LOAD;
          end else if (gain_sums_valid) begin
            if (sum_e == '0) begin
              job.done <= 1'b1;
              job.status <= ST_ALIGN_RANGE;
              state_q <= AL_IDLE;
            end else begin
              negative_q <= sum_c_re < 0;
              state_q <= AL_GAIN_RE;
            end
          end
        end

        AL_GAIN_RE: begin
          if (div_done) begin
            gain_re_q <= negative_q ? -$signed(
                {1'b0, div_quotient}
            ) : $signed(
                {1'b0, div_quotient}
            );
            negative_q <= sum_c_im < 0;
            state_q <= AL_GAIN_IM;
          end
        end

        AL_GAIN_IM: begin
          if (div_done) begin
            gain_im_q <= negative_q ? -$signed(
                {1'b0, div_quotient}
            ) : $signed(
                {1'b0, div_quotient}
            );
            aligned_q <= 1'b1;
            job.done <= 1'b1;
            job.status <= ST_OK;
            state_q <= AL_IDLE;
          end
        end

        default: state_q <= AL_IDLE;
      endcase

      if (job.abort && job_running) begin
        reading_q <= 1'b0;
        job.done <= 1'b1;
        job.status <= ST_FAULT;
        state_q <= AL_IDLE;
      end
    end
  end

  assign u_wide = 32'(u_q);

  // FARROW WEIGHTS
  // Evaluated once per job over four cycles: the two-factor products, then the third factor,
  // then the division by six as a multiply by its Q16 reciprocal.
  always_ff @(posedge clk) begin
    if (state_q == AL_WEIGHTS) begin
      case (weight_step_q)
        3'd0: begin
          base_shift_q <= fraction_q < 0;
          u_q <= fraction_q < 0 ? 9'(fraction_q + 10'sd256) : 9'(fraction_q);
        end
        3'd1: begin
          pair_q[0] <= u_wide * (u_wide - 32'sd256);
          pair_q[1] <= (u_wide + 32'sd256) * (u_wide - 32'sd256);
          pair_q[2] <= (u_wide + 32'sd256) * u_wide;
          pair_q[3] <= (u_wide + 32'sd256) * u_wide;
        end
        3'd2: begin
          t_m1_q <= pair_q[0] * (u_wide - 32'sd512);
          t_0_q  <= pair_q[1] * (u_wide - 32'sd512);
          t_1_q  <= pair_q[2] * (u_wide - 32'sd512);
          t_2_q  <= pair_q[3] * (u_wide - 32'sd256);
        end
        3'd3: begin
          weight_q[0] <= 18'((-64'(t_m1_q) * THIRD_Q16) >>> 26);
          weight_q[1] <= 18'(t_0_q >>> 11);
          weight_q[2] <= 18'((-t_1_q) >>> 11);
          weight_q[3] <= 18'((64'(t_2_q) * THIRD_Q16) >>> 26);
        end
        default: ;
      endcase
    end
  end

  // STREAM DATAPATH
  hdp_align_stream #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS(CROSS_TERMS),
      .VALUE_W(STREAM_W),
      .GAIN_W(GAIN_W)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_wr(tbl_wr),
      .in_valid(capmem.rvalid && !flag_search_q[1]),
      .in_output(flag_output_q[1]),
      .in_last(flag_last_q[1]),
      .in_gain(flag_gain_q[1]),
      .in_peaks(flag_peaks_q[1]),
      .sums_clear(state_q == AL_IDLE),
      .in_ref(capmem.ref_data),
      .in_obs(capmem.obs_data),
      .weight(weight_q),
      .ep_peak(cfg.glob.ep_peak),
      .gain_re(gain_re_q),
      .gain_im(gain_im_q),
      .out_valid(stream.valid),
      .out_last(stream.last),
      .out_x(stream.x_al),
      .out_r(stream.r_al),
      .out_y(stream.y_al),
      .sums_valid(gain_sums_valid),
      .sum_c_re(sum_c_re),
      .sum_c_im(sum_c_im),
      .sum_e(sum_e),
      .sum_s(sum_s)
  );

endmodule
