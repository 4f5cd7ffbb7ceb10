// Correlation and LMS passes requested by hdp_solve, with their results from hdp_corr.
interface hdp_pass_if;
  import hdp_pkg::*;

  typedef enum logic [1:0] {
    LANE_OFF = 2'd0,
    LANE_R   = 2'd1,  // sum conj(psi_a) psi_b
    LANE_P   = 2'd2,  // sum conj(psi_a) target
    LANE_EP  = 2'd3   // re: sum |x_al - y_al|^2, im: sum |x_al|^2
  } lane_op_e;

  typedef struct packed {
    lane_op_e op;
    logic [COEF_INDEX_W-1:0] a;  // basis index k*M + m
    logic [COEF_INDEX_W-1:0] b;
  } lane_t;

  logic req;
  logic ready;
  logic basis_on_x;  // basis on x_al (second pass of two_pass), else on y_al
  hdp_pairing_t pairing;  // cross terms of the job, the copy taken at dispatch
  logic lms;  // LMS pass: every sample is pushed on the sample outputs, no sums
  logic [CAP_LEN_W-1:0] first;  // first analysis sample of an LMS pass, 0 otherwise
  logic [CAP_LEN_W-1:0] count;
  lane_t [CORR_LANES-1:0] lane;

  logic done;  // pulse, results valid; an LMS pass gives it after its last sample
  hdp_cfloat_t [CORR_LANES-1:0] result;

  // LMS samples, in analysis order, one per cycle at most
  logic sample_valid;
  hdp_lms_sample_t sample;

  modport master(output req, output basis_on_x, output pairing, output lms, output first, output count,
                 output lane, input ready, input done, input result, input sample_valid,
                 input sample);
  modport slave(input req, input basis_on_x, input pairing, input lms, input first, input count, input lane,
                output ready, output done, output result, output sample_valid, output sample);
endinterface
