// Aligned stream datapath: replica, Farrow filters, gain and the sums of the fraction and gain passes.
module hdp_align_stream
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned VALUE_W = 18,
    parameter int unsigned GAIN_W = 18
) (
    input logic clk,
    input logic rst_n,

    hdp_tbl_wr_if.dst tbl_wr,

    // read data and its flags, in step with the capture memories
    input logic                  in_valid,
    input logic                  in_output,   // the sample leaves on the stream or feeds the sums
    input logic                  in_last,
    input logic                  in_gain,     // gain-estimate pass, nothing leaves on the stream
    input logic                  in_peaks,    // gain pass that leaves out the samples around peaks
    input logic                  sums_clear,  // no job running, so no gain pass is open
    input logic [CAP_WORD_W-1:0] in_ref,
    input logic [CAP_WORD_W-1:0] in_obs,

    input logic        [         3:0][17:0] weight,
    input logic        [SAMPLE_W-1:0]       ep_peak,
    input logic signed [  GAIN_W-1:0]       gain_re,
    input logic signed [  GAIN_W-1:0]       gain_im,

    output logic                 out_valid,
    output logic                 out_last,
    output logic [2*VALUE_W-1:0] out_x,
    output logic [2*VALUE_W-1:0] out_r,
    output logic [2*VALUE_W-1:0] out_y,

    output logic               sums_valid,  // pulse after the last sample of a gain pass
    output logic signed [45:0] sum_c_re,
    output logic signed [45:0] sum_c_im,
    output logic        [39:0] sum_e,
    output logic        [47:0] sum_s
);

  localparam int unsigned LAT_FILTER = 3;
  localparam int unsigned LAT_REPLICA = lat_mpoly(CROSS_TERMS);
  localparam int unsigned GAIN_SHIFT = 10;
  localparam int unsigned PRODUCT_W = GAIN_W + SAMPLE_W;
  localparam logic signed [PRODUCT_W:0] HALF = (PRODUCT_W + 1)'(1) <<< (GAIN_SHIFT - 1);
  localparam logic signed [PRODUCT_W:0] VALUE_MAX = ((PRODUCT_W + 1)'(1) <<< (VALUE_W - 1)) - 1'b1;
  localparam logic signed [PRODUCT_W:0] VALUE_MIN = -((PRODUCT_W + 1)'(1) <<< (VALUE_W - 1));
  localparam int unsigned PEAK_REACH = 2;  // samples left out on each side of a peak
  localparam int unsigned LATE = PEAK_REACH + 1;  // C and E behind S, for the peak of n + 2

  typedef logic signed [PRODUCT_W:0] wide_t;

  hdp_iq_t x_line[1:LAT_REPLICA];
  hdp_iq_t replica_out;
  hdp_iq_t y_raw_q[LAT_FILTER+LATE];
  logic signed [PRODUCT_W-1:0] y_product_q[4];
  wide_t y_re;
  wide_t y_im;
  logic [LAT_FILTER-1:0] output_q;
  logic [LAT_FILTER-1:0] last_q;
  logic [LAT_FILTER-1:0] gain_q;
  logic [LAT_FILTER-1:0] peaks_q;

  logic signed [VALUE_W-1:0] x_al_i;
  logic signed [VALUE_W-1:0] x_al_q;
  logic [2*VALUE_W-1:0] x_late_q[LATE];
  logic signed [VALUE_W-1:0] x_term_i;
  logic signed [VALUE_W-1:0] x_term_q;
  hdp_iq_t y_term;
  logic signed [2*VALUE_W-1:0] cross_q[4];
  logic [2*SAMPLE_W-1:0] energy_q[2];
  logic [2*VALUE_W-1:0] square_q[2];
  logic sum_step_q;
  logic sum_first_q;
  logic sum_last_q;
  logic sum_open_q;
  logic sum_peaks_q;
  logic signed [45:0] pair_c_re_q;
  logic signed [45:0] pair_c_im_q;
  logic [39:0] pair_e_q;
  logic [47:0] pair_s_q;
  logic pair_step_q;
  logic pair_first_q;
  logic pair_last_q;
  logic pair_peaks_q;
  logic [LATE-1:0] late_step_q;
  logic [LATE-1:0] late_first_q;
  logic [LATE-1:0] late_last_q;

  // peaks of the gain pass
  logic [SAMPLE_W-1:0] peak_limit_q;
  logic [2*SAMPLE_W-1:0] peak_square_q;
  logic peak_off_q;
  logic peak_q;
  logic [2*PEAK_REACH-1:0] peak_history_q;
  logic drop;
  /* verilator lint_off UNUSEDSIGNAL */  // validity travels with the read flags
  logic replica_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [VALUE_W-1:0] saturate(input wide_t value);
    if (value > VALUE_MAX) return VALUE_MAX[VALUE_W-1:0];
    if (value < VALUE_MIN) return VALUE_MIN[VALUE_W-1:0];
    return value[VALUE_W-1:0];
  endfunction

  // REFERENCE AND REPLICA
  always_ff @(posedge clk) begin
    x_line[1] <= hdp_iq_t'(in_ref);
    for (int stage = 2; stage <= LAT_REPLICA; stage++) x_line[stage] <= x_line[stage-1];
  end

  hdp_replica #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) u_replica (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_wr(tbl_wr),
      .set_identity(1'b0),
      .in_valid(in_valid),
      .in_data(hdp_iq_t'(in_ref)),
      .out_valid(replica_valid),
      .out_data(replica_out)
  );

  hdp_align_farrow u_farrow_x (
      .clk(clk),
      .weight(weight),
      .in_data(x_line[LAT_REPLICA]),
      .out_data(out_x)
  );

  hdp_align_farrow u_farrow_r (
      .clk(clk),
      .weight(weight),
      .in_data(replica_out),
      .out_data(out_r)
  );

  // OBSERVATION TIMES GAIN
  // The observation is read LAT_REPLICA cycles after the reference of the same output sample, so
  // its path is only as long as the filters.
  always_ff @(posedge clk) begin
    y_raw_q[0] <= hdp_iq_t'(in_obs);
    for (int s = 1; s < LAT_FILTER + LATE; s++) y_raw_q[s] <= y_raw_q[s-1];
    y_product_q[0] <= gain_re * y_raw_q[0].i;
    y_product_q[1] <= gain_im * y_raw_q[0].q;
    y_product_q[2] <= gain_re * y_raw_q[0].q;
    y_product_q[3] <= gain_im * y_raw_q[0].i;
  end

  assign y_re = (wide_t'(y_product_q[0]) - wide_t'(y_product_q[1]) + HALF) >>> GAIN_SHIFT;
  assign y_im = (wide_t'(y_product_q[2]) + wide_t'(y_product_q[3]) + HALF) >>> GAIN_SHIFT;

  always_ff @(posedge clk) begin
    out_y <= {saturate(y_im), saturate(y_re)};
  end

  // FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_q <= '0;
      last_q   <= '0;
      gain_q   <= '0;
      peaks_q  <= '0;
    end else begin
      output_q <= {output_q[LAT_FILTER-2:0], in_valid && in_output};
      last_q   <= {last_q[LAT_FILTER-2:0], in_valid && in_output && in_last};
      gain_q   <= {gain_q[LAT_FILTER-2:0], in_gain};
      peaks_q  <= {peaks_q[LAT_FILTER-2:0], in_peaks};
    end
  end

  assign out_valid = output_q[LAT_FILTER-1] && !gain_q[LAT_FILTER-1];
  assign out_last = last_q[LAT_FILTER-1] && !gain_q[LAT_FILTER-1];

  // FRACTION AND GAIN SUMS
  // C and E are formed LATE cycles after S, so that the peak verdict of sample n, which needs the
  // peak of n + 2, is known when the pair of n reaches the accumulators.
  assign x_al_i = out_x[VALUE_W-1:0];
  assign x_al_q = out_x[2*VALUE_W-1:VALUE_W];

  always_ff @(posedge clk) begin
    x_late_q[0] <= out_x;
    for (int stage = 1; stage < LATE; stage++) x_late_q[stage] <= x_late_q[stage-1];
  end

  assign x_term_i = x_late_q[LATE-1][VALUE_W-1:0];
  assign x_term_q = x_late_q[LATE-1][2*VALUE_W-1:VALUE_W];
  assign y_term   = y_raw_q[LAT_FILTER+LATE-1];

  always_ff @(posedge clk) begin
    cross_q[0]  <= x_term_i * y_term.i;
    cross_q[1]  <= x_term_q * y_term.q;
    cross_q[2]  <= x_term_q * y_term.i;
    cross_q[3]  <= x_term_i * y_term.q;
    energy_q[0] <= y_term.i * y_term.i;
    energy_q[1] <= y_term.q * y_term.q;
    square_q[0] <= x_al_i * x_al_i;
    square_q[1] <= x_al_q * x_al_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_step_q   <= 1'b0;
      sum_first_q  <= 1'b0;
      sum_last_q   <= 1'b0;
      sum_open_q   <= 1'b0;
      sum_peaks_q  <= 1'b0;
      pair_step_q  <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q  <= 1'b0;
      pair_peaks_q <= 1'b0;
      late_step_q  <= '0;
      late_first_q <= '0;
      late_last_q  <= '0;
      sums_valid   <= 1'b0;
    end else begin
      sum_step_q  <= output_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1];
      sum_first_q <= output_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1] && !sum_open_q;
      sum_last_q  <= last_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1];
      sum_peaks_q <= peaks_q[LAT_FILTER-1];
      if (output_q[LAT_FILTER-1] && gain_q[LAT_FILTER-1]) sum_open_q <= 1'b1;
      if (sum_last_q || sums_clear) sum_open_q <= 1'b0;
      pair_step_q  <= sum_step_q;
      pair_first_q <= sum_first_q;
      pair_last_q  <= sum_last_q;
      pair_peaks_q <= sum_peaks_q;
      late_step_q  <= {late_step_q[LATE-2:0], pair_step_q};
      late_first_q <= {late_first_q[LATE-2:0], pair_first_q};
      late_last_q  <= {late_last_q[LATE-2:0], pair_last_q};
      sums_valid   <= late_last_q[LATE-1];
    end
  end

  // The two products of each sum are added a cycle ahead of the accumulator, because the
  // three-operand add left the four-channel build too little slack.
  always_ff @(posedge clk) begin
    pair_c_re_q <= 46'(cross_q[0]) + 46'(cross_q[1]);
    pair_c_im_q <= 46'(cross_q[2]) - 46'(cross_q[3]);
    pair_e_q    <= 40'(energy_q[0]) + 40'(energy_q[1]);
    pair_s_q    <= 48'(square_q[0]) + 48'(square_q[1]);
  end

  // PEAK WINDOW
  // EP_PEAK is taken with each sample as it leaves the filter, so its square meets the energy of
  // that sample. At or above full scale it leaves out nothing, even an x_al beyond full scale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_limit_q  <= '0;
      peak_square_q <= '0;
      peak_off_q    <= 1'b0;
    end else begin
      peak_limit_q  <= ep_peak;
      peak_square_q <= peak_limit_q * peak_limit_q;
      peak_off_q    <= peak_limit_q[SAMPLE_W-1];
    end
  end

  // The window counts cycles, which is exact because the samples of a gain pass arrive back to
  // back and passes lie far apart, as the bound checker asserts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_q <= 1'b0;
      peak_history_q <= '0;
    end else begin
      peak_q <= pair_step_q && pair_peaks_q && !peak_off_q && (pair_s_q > 48'(peak_square_q));
      peak_history_q <= {peak_history_q[2*PEAK_REACH-2:0], peak_q};
    end
  end

  assign drop = peak_q || (|peak_history_q);

  // ACCUMULATORS
  always_ff @(posedge clk) begin
    if (pair_step_q) begin
      if (pair_first_q) begin
        sum_s <= pair_s_q;
      end else begin
        sum_s <= sum_s + pair_s_q;
      end
    end
  end

  // A left-out first sample still opens the pass, with zero sums.
  always_ff @(posedge clk) begin
    if (late_step_q[LATE-1]) begin
      if (late_first_q[LATE-1]) begin
        sum_c_re <= drop ? '0 : pair_c_re_q;
        sum_c_im <= drop ? '0 : pair_c_im_q;
        sum_e <= drop ? '0 : pair_e_q;
      end else if (!drop) begin
        sum_c_re <= sum_c_re + pair_c_re_q;
        sum_c_im <= sum_c_im + pair_c_im_q;
        sum_e <= sum_e + pair_e_q;
      end
    end
  end

endmodule
