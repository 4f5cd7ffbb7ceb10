// Interrupt status, enable and the level interrupt output.
module hdp_regs_irq
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    compl_written,
    input logic                    overflow,
    input logic [NUM_CHANNELS-1:0] fault,
    input logic [             4:0] compl_count,

    input  logic             status_write,  // write one to clear
    input  logic             enable_write,
    input  logic [IRQ_W-1:0] wdata,
    output logic [IRQ_W-1:0] status,
    output logic [IRQ_W-1:0] enable,
    output logic             irq
);

  localparam logic [4:0] COMPL_FULL = 5'(COMPL_FIFO_DEPTH);

  logic [NUM_CHANNELS-1:0] fault_q;
  logic compl_full_q;
  logic compl_full;
  logic [IRQ_W-1:0] events;

  // EVENTS
  assign compl_full = (compl_count == COMPL_FULL);

  always_comb begin
    events = '0;
    events[IRQ_COMPLETION] = compl_written;
    events[IRQ_OVERFLOW] = overflow;
    events[IRQ_FAULT] = |(fault & ~fault_q);
    events[IRQ_COMPL_FULL] = compl_full && !compl_full_q;
  end

  // STATUS AND ENABLE
  // An event in the cycle of a write-one-to-clear keeps its bit set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= '0;
      compl_full_q <= 1'b0;
      status <= '0;
      enable <= '0;
    end else begin
      fault_q <= fault;
      compl_full_q <= compl_full;
      status <= (status & ~(status_write ? wdata : '0)) | events;
      if (enable_write) enable <= wdata;
    end
  end

  assign irq = |(status & enable);

endmodule
