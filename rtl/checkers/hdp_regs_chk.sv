// Assertions on the APB port, the window handshakes and the interrupt.
module hdp_regs_chk
  import hdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PADDR_W-1:0] paddr,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [       31:0] pwdata,
    input logic               pready,
    input logic               pslverr,
    input logic               irq,
    input logic [  IRQ_W-1:0] irq_status,
    input logic [  IRQ_W-1:0] irq_enable,

    input logic cap_req,
    input logic cap_ack,
    input logic coef_req,
    input logic coef_ack,
    input logic push,
    input logic full
);

  default clocking cb @(posedge clk);
  endclocking

  // RESET
  a_ready_low_in_reset :
  assert property (!rst_n |-> !pready && !pslverr);

  // APB PROTOCOL
  a_ready_in_access :
  assert property (disable iff (!rst_n) pready |-> psel && penable);
  a_error_with_ready :
  assert property (disable iff (!rst_n) pslverr |-> pready);
  a_setup_then_access :
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_stable_while_waiting :
  assert property (disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )));

  // WINDOWS
  a_cap_req_held :
  assert property (disable iff (!rst_n) cap_req && !cap_ack |=> cap_req);
  a_coef_req_held :
  assert property (disable iff (!rst_n) coef_req && !coef_ack |=> coef_req);
  a_one_window :
  assert property (disable iff (!rst_n) !(cap_req && coef_req));

  // QUEUE PUSH AND INTERRUPT
  a_push_not_full :
  assert property (disable iff (!rst_n) push |-> !full);
  a_irq_level :
  assert property (disable iff (!rst_n) irq == |(irq_status & irq_enable));

endmodule

bind hdp_regs hdp_regs_chk u_hdp_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .cap_req(cap_win.req),
    .cap_ack(cap_win.ack),
    .coef_req(coef_win.req),
    .coef_ack(coef_win.ack),
    .push(cmd.push),
    .full(cmd.full)
);
