// Register window access into a memory owned by another unit.
interface hdp_win_if #(
    parameter int unsigned ADDR_W = 16
);
  logic req;  // held until ack
  logic [ADDR_W-1:0] addr;  // word address inside the window
  logic ack;  // pulse, rdata and err valid
  logic [31:0] rdata;
  logic err;  // memory in use by a job, rdata is zero

  modport master(output req, output addr, input ack, input rdata, input err);
  modport slave(input req, input addr, output ack, output rdata, output err);
endinterface
