// Job request from hdp_seq to an engine and its completion.
interface hdp_job_if;
  import hdp_pkg::*;

  logic req;
  logic ready;  // engine accepts the job in this cycle
  hdp_job_t job;
  logic verify;  // EP gate applies (an unverified commit exists)
  logic [FP_W-1:0] ep_base;  // EP baseline of the unverified candidate
  logic [FP_W-1:0] ep_prev;  // EP of the previous kept version, for convergence
  logic ep_prev_valid;
  logic abort;  // stop the running job of this channel at once

  logic done;  // pulse, one per accepted job, also after an abort
  hdp_status_e status;
  logic [FP_W-1:0] ep;
  logic ep_rose;  // ep > fma(ep_base, VERIFY_MARGIN, ep_base) + VERIFY_FLOOR
  logic ep_close;  // |ep - ep_prev| < CONV_THRESHOLD
  logic busy;  // a job is running

  modport seq(output req, output job, output verify, output ep_base, output ep_prev,
              output ep_prev_valid, output abort, input ready, input done, input status, input ep,
              input ep_rose, input ep_close, input busy);
  modport engine(input req, input job, input verify, input ep_base, input ep_prev,
                 input ep_prev_valid, input abort, output ready, output done, output status,
                 output ep, output ep_rose, output ep_close, output busy);
endinterface
