// Read port of the two capture memories, fixed read latency CAPMEM_LATENCY.
interface hdp_capmem_if;
  import hdp_pkg::*;

  localparam int unsigned CAPMEM_LATENCY = 2;

  logic req;
  logic [CAP_ADDR_W-1:0] ref_addr;
  logic [CAP_ADDR_W-1:0] obs_addr;
  logic rvalid;
  logic [CAP_WORD_W-1:0] ref_data;  // {q, i} of x
  logic [CAP_WORD_W-1:0] obs_data;  // {q, i} of y, sign-extended to 16 bits

  modport master(output req, output ref_addr, output obs_addr, input rvalid, input ref_data,
                 input obs_data);
  modport slave(input req, input ref_addr, input obs_addr, output rvalid, output ref_data,
                output obs_data);
endinterface
