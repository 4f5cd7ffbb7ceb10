// Bridge from register reads to the capture and coefficient windows.
module hdp_regs_win
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic               access,
    input  logic               write,
    input  logic [PADDR_W-1:0] addr,
    output logic               hit,         // a window read, answered with resp_valid
    output logic               resp_valid,
    output logic [       31:0] resp_rdata,
    output logic               resp_err,

    hdp_win_if.master cap_win,
    hdp_win_if.master coef_win
);

  localparam int unsigned WORD_W = PADDR_W - 4;  // word address inside either window
  localparam int unsigned CAP_WINDOW_W = CAP_ADDR_W + 1;
  localparam int unsigned COEF_WINDOW_W = CHANNEL_W + 10;

  logic window_read;
  logic cap_select;
  logic [CHANNEL_W-1:0] coef_channel;
  logic absent_channel;
  logic cap_req_q;
  logic coef_req_q;
  logic [WORD_W-1:0] word_q;

  // DECODE
  // 0x10000 to 0x17FFF is the capture window and 0x18000 to 0x1FFFF the coefficient window.
  assign window_read  = access && !write && addr[PADDR_W-1];
  assign cap_select   = !addr[PADDR_W-2];
  assign coef_channel = addr[12+:CHANNEL_W];
  always_comb begin
    absent_channel = !cap_select;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (coef_channel == CHANNEL_W'(c)) absent_channel = 1'b0;
    end
  end

  assign hit = window_read;

  // REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_req_q  <= 1'b0;
      coef_req_q <= 1'b0;
    end else begin
      if (window_read && cap_select) cap_req_q <= 1'b1;
      else if (cap_win.ack) cap_req_q <= 1'b0;
      if (window_read && !cap_select && !absent_channel) coef_req_q <= 1'b1;
      else if (coef_win.ack) coef_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (window_read) word_q <= addr[WORD_W+1:2];
  end

  assign cap_win.req   = cap_req_q;
  assign cap_win.addr  = word_q[CAP_WINDOW_W-1:0];
  assign coef_win.req  = coef_req_q;
  assign coef_win.addr = word_q[COEF_WINDOW_W-1:0];

  // RESPONSE
  // A channel that is not built reads zero at once, like its registers.
  always_comb begin
    resp_valid = 1'b0;
    resp_rdata = '0;
    resp_err   = 1'b0;
    if (window_read && absent_channel) begin
      resp_valid = 1'b1;
    end else if (cap_req_q && cap_win.ack) begin
      resp_valid = 1'b1;
      resp_rdata = cap_win.err ? '0 : cap_win.rdata;
      resp_err   = cap_win.err;
    end else if (coef_req_q && coef_win.ack) begin
      resp_valid = 1'b1;
      resp_rdata = coef_win.err ? '0 : coef_win.rdata;
      resp_err   = coef_win.err;
    end
  end

endmodule
