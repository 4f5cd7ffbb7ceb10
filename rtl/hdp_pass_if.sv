// Correlation passes requested by hdp_solve and their binary32 results from hdp_corr.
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
  logic [CAP_LEN_W-1:0] count;
  lane_t [CORR_LANES-1:0] lane;

  logic done;  // pulse, results valid
  hdp_cfloat_t [CORR_LANES-1:0] result;

  modport master(output req, output basis_on_x, output count, output lane, input ready, input done,
                 input result);
  modport slave(input req, input basis_on_x, input count, input lane, output ready, output done,
                output result);
endinterface
