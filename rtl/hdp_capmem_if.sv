// Read port of the two capture memories (data two cycles after req) and the buffer state.
interface hdp_capmem_if;
  import hdp_pkg::*;

  localparam int unsigned CAPTURE_SEQ_W = 8;

  logic req;
  logic [CAP_ADDR_W-1:0] ref_addr;
  logic [CAP_ADDR_W-1:0] obs_addr;
  logic rvalid;
  logic [CAP_WORD_W-1:0] ref_data;  // {q, i} of x
  logic [CAP_WORD_W-1:0] obs_data;  // {q, i} of y, sign-extended to 16 bits

  // buffer state
  logic buf_valid;  // a completed capture is held
  logic [CHANNEL_W-1:0] buf_channel;
  logic [CAP_LEN_W-1:0] buf_len;
  logic [CAPTURE_SEQ_W-1:0] buf_seq;  // counts accepted captures

  modport master(
      output req,
      output ref_addr,
      output obs_addr,
      input rvalid,
      input ref_data,
      input obs_data,
      input buf_valid,
      input buf_channel,
      input buf_len,
      input buf_seq
  );
  modport slave(
      input req,
      input ref_addr,
      input obs_addr,
      output rvalid,
      output ref_data,
      output obs_data,
      output buf_valid,
      output buf_channel,
      output buf_len,
      output buf_seq
  );
endinterface
