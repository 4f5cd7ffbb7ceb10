// APB4 slave front end with registered response.
module hdp_regs_apb
  import hdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    output logic access,  // one pulse per transfer, in its first cycle
    input logic resp_valid,  // with access, or later for a window read
    input logic [31:0] resp_rdata,
    input logic resp_err
);

  logic waiting_q;
  logic ready_q;
  logic error_q;

  // TRANSFER START
  // The address phase already decodes, so a register access completes in its access phase.
  // pready stays low in the cycle after a completion, which is the next transfer's address phase.
  assign access = psel && !waiting_q && !ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      ready_q   <= 1'b0;
      error_q   <= 1'b0;
      prdata    <= '0;
    end else begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      if ((access || waiting_q) && resp_valid) begin
        waiting_q <= 1'b0;
        ready_q   <= 1'b1;
        error_q   <= resp_err;
        prdata    <= resp_err ? '0 : resp_rdata;
      end else if (access) begin
        waiting_q <= 1'b1;
      end
    end
  end

  // A reset that falls in a completion cycle must not complete the transfer.
  assign pready  = ready_q && rst_n;
  assign pslverr = error_q && rst_n;

endmodule
