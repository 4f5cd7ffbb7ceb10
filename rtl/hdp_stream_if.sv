// Aligned stream from hdp_align to hdp_corr, replayed on request.
interface hdp_stream_if;
  import hdp_pkg::*;

  localparam int unsigned STREAM_W = 18;

  typedef struct packed {
    logic signed [STREAM_W-1:0] q;
    logic signed [STREAM_W-1:0] i;
  } stream_iq_t;

  // request from hdp_corr
  logic req;
  logic ready;  // request accepted
  logic [CAP_ADDR_W-1:0] start;  // first aligned sample
  logic [CAP_LEN_W-1:0] count;

  // stream back, one sample per clock
  logic valid;
  logic last;
  stream_iq_t x_al;  // reference through the Farrow filter
  stream_iq_t r_al;  // replica output through its Farrow filter
  stream_iq_t y_al;  // observation at the integer lag times the normalising gain

  modport master(output req, output start, output count, input ready, input valid, input last,
                 input x_al, input r_al, input y_al);
  modport slave(input req, input start, input count, output ready, output valid, output last,
                output x_al, output r_al, output y_al);
endinterface
