// Squared-envelope correlation sums of eight lags over one pass of the capture.
module hdp_align_search
  import hdp_pkg::*;
#(
    parameter int unsigned LAGS = ALIGN_LAGS_PER_PASS
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input logic                  in_accumulate,  // ex belongs to the correlation range
    input logic                  in_first,
    input logic                  in_last,
    input logic [CAP_WORD_W-1:0] in_ref,
    input logic [CAP_WORD_W-1:0] in_obs,

    output logic                  sums_valid,  // pulse after the last sample
    output logic [    27:0]       sum_x,
    output logic [    42:0]       sum_xx,
    output logic [LAGS-1:0][27:0] sum_y,
    output logic [LAGS-1:0][42:0] sum_yy,
    output logic [LAGS-1:0][42:0] sum_xy
);

  localparam int unsigned ENV_W = 16;
  localparam int unsigned SQUARE_W = 2 * ENV_W;
  localparam int unsigned REF_SHIFT = 16;
  localparam int unsigned OBS_SHIFT = 12;

  logic signed [SAMPLE_W-1:0] ref_i;
  logic signed [SAMPLE_W-1:0] ref_q;
  logic signed [SAMPLE_W-1:0] obs_i;
  logic signed [SAMPLE_W-1:0] obs_q;
  logic [ENV_W-1:0] ex_q;
  logic [ENV_W-1:0] ey_q;
  logic valid_q;
  logic [2:0] accumulate_q;
  logic [2:0] first_q;
  logic [2:0] last_q;

  logic [ENV_W-1:0] ex_shift_q;
  logic [SQUARE_W-1:0] exx_q;
  logic [LAGS-1:0][ENV_W-1:0] ey_line_q;  // [0] newest
  logic [LAGS-1:0][SQUARE_W-1:0] eyy_line_q;
  logic [LAGS-1:0][SQUARE_W-1:0] exy_q;
  logic [LAGS-1:0][ENV_W-1:0] ey_pair_q;
  logic [LAGS-1:0][SQUARE_W-1:0] eyy_pair_q;
  logic [ENV_W-1:0] ex_pair_q;

  function automatic logic [32:0] square(input logic signed [SAMPLE_W-1:0] value);
    logic signed [32:0] wide;
    wide = 33'(value);
    return wide * wide;
  endfunction

  function automatic logic [SQUARE_W-1:0] square_env(input logic [ENV_W-1:0] value);
    logic [SQUARE_W-1:0] wide;
    wide = SQUARE_W'(value);
    return wide * wide;
  endfunction

  assign ref_i = in_ref[SAMPLE_W-1:0];
  assign ref_q = in_ref[2*SAMPLE_W-1:SAMPLE_W];
  assign obs_i = in_obs[SAMPLE_W-1:0];
  assign obs_q = in_obs[2*SAMPLE_W-1:SAMPLE_W];

  // ENVELOPES
  always_ff @(posedge clk) begin
    ex_q <= ENV_W'((square(ref_i) + square(ref_q)) >> REF_SHIFT);
    ey_q <= ENV_W'((square(obs_i) + square(obs_q)) >> OBS_SHIFT);
  end

  // LAG LINE
  always_ff @(posedge clk) begin
    if (valid_q) begin
      ey_line_q  <= {ey_line_q[LAGS-2:0], ey_q};
      eyy_line_q <= {eyy_line_q[LAGS-2:0], square_env(ey_q)};
      ex_shift_q <= ex_q;
    end
  end

  // PRODUCTS
  // Lag d0 + j pairs ex(n) with the line entry LAGS-1-j, because ex lags the newest ey by LAGS-1.
  always_ff @(posedge clk) begin
    ex_pair_q <= ex_shift_q;
    exx_q <= ex_shift_q * ex_shift_q;
    for (int j = 0; j < LAGS; j++) begin
      exy_q[j] <= ex_shift_q * ey_line_q[LAGS-1-j];
      ey_pair_q[j] <= ey_line_q[LAGS-1-j];
      eyy_pair_q[j] <= eyy_line_q[LAGS-1-j];
    end
  end

  // ACCUMULATE
  always_ff @(posedge clk) begin
    if (accumulate_q[2]) begin
      if (first_q[2]) begin
        sum_x  <= 28'(ex_pair_q);
        sum_xx <= 43'(exx_q);
        for (int j = 0; j < LAGS; j++) begin
          sum_y[j]  <= 28'(ey_pair_q[j]);
          sum_yy[j] <= 43'(eyy_pair_q[j]);
          sum_xy[j] <= 43'(exy_q[j]);
        end
      end else begin
        sum_x  <= sum_x + 28'(ex_pair_q);
        sum_xx <= sum_xx + 43'(exx_q);
        for (int j = 0; j < LAGS; j++) begin
          sum_y[j]  <= sum_y[j] + 28'(ey_pair_q[j]);
          sum_yy[j] <= sum_yy[j] + 43'(eyy_pair_q[j]);
          sum_xy[j] <= sum_xy[j] + 43'(exy_q[j]);
        end
      end
    end
  end

  // FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      accumulate_q <= '0;
      first_q <= '0;
      last_q <= '0;
      sums_valid <= 1'b0;
    end else begin
      valid_q <= in_valid;
      accumulate_q <= {accumulate_q[1:0], in_valid && in_accumulate};
      first_q <= {first_q[1:0], in_first};
      last_q <= {last_q[1:0], in_valid && in_last};
      sums_valid <= last_q[2];
    end
  end

endmodule
