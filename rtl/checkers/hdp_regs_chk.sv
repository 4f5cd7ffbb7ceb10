// Assertions on the APB port, the window handshakes and the interrupt.
module hdp_regs_chk
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned WIDE = 0
) (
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
    input logic full,

    input hdp_chan_cfg_t [NUM_CHANNELS-1:0] chan,
    input logic          [NUM_CHANNELS-1:0] solve_pending,

    input logic          [NUM_CHANNELS-1:0] odd_locked,
    input logic          [NUM_CHANNELS-1:0] chan_idle,
    input logic          [NUM_CHANNELS-1:0] wide,
    input logic          [NUM_CHANNELS-1:0] flush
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

  // PAIRING
  // A write in its address phase is refused exactly while a SOLVE of the channel is pending, and
  // only an accepted write changes the register.
  localparam int TERMS = int'(CROSS_TERMS);

  logic setup_write;

  assign setup_write = psel && !penable && pwrite &&
      paddr[PADDR_W-1:5] == REG_PAIRING_BASE[PADDR_W-1:5];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pairing
    logic hit;
    logic accepted;
    hdp_pairing_t word;
    hdp_pairing_t written;
    hdp_pairing_t pairing;

    assign hit = setup_write && paddr[4:2] == 3'(c) && CROSS_TERMS > 0;
    assign accepted = hit && !solve_pending[c] && !odd_locked[c];

    assign word = word_to_pairing(pwdata);
    assign pairing = chan[c].pairing;

    always_comb begin
      written = PAIRING_NONE;
      for (int term = 0; term < TERMS; term++) written[term] = word[term];
    end

    // The previous cycle is kept in registers here, because $past inside this generate loop gave
    // false failures under Verilator.
    logic hit_q;
    logic locked_q;
    logic checked_q;
    hdp_pairing_t expected_q;

    always_ff @(posedge clk) begin
      hit_q <= hit && rst_n;
      locked_q <= solve_pending[c] || odd_locked[c];
      checked_q <= rst_n;
      expected_q <= accepted ? written : pairing;
    end

    a_pairing_refused :
    assert property (disable iff (!rst_n) hit_q |-> pready && pslverr == locked_q);
    a_pairing_register :
    assert property (disable iff (!rst_n) checked_q |-> pairing == expected_q);
  end

  // WIDE MODE
  // A WIDE_MODE write that changes a pair with a busy channel is refused. Both lanes of a pair
  // agree, the flush is a single pulse with the new mode, and the odd lane of a wide pair shows the
  // settings of the even lane.
  logic wide_write;
  /* verilator lint_off UNUSEDSIGNAL */  // both lanes agree, so the even one is checked
  logic [NUM_CHANNELS-1:0] wide_prev_q;
  logic [NUM_CHANNELS-1:0] flush_prev_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wide_write = psel && !penable && pwrite && paddr[PADDR_W-1:2] == REG_WIDE_MODE[PADDR_W-1:2];

  always_ff @(posedge clk) begin
    wide_prev_q  <= wide;
    flush_prev_q <= flush & {NUM_CHANNELS{rst_n}};
  end

  for (genvar k = 0; k < NUM_CHANNELS / 2; k++) begin : g_pair
    logic busy_change;

    assign busy_change = WIDE != 0 && wide_write && (pwdata[k] != wide[2*k]) &&
        !(chan_idle[2*k] && chan_idle[2*k+1]);

    a_wide_busy_refused :
    assert property (disable iff (!rst_n) busy_change |=> pready && pslverr);
    a_lanes_agree :
    assert property (disable iff (!rst_n) wide[2*k] == wide[2*k+1] && flush[2*k] == flush[2*k+1]);
    a_flush_on_change :
    assert property (disable iff (!rst_n) ##1 flush[2*k] == (wide[2*k] != wide_prev_q[2*k]));
    a_flush_single :
    assert property (disable iff (!rst_n) flush_prev_q[2*k] |-> !flush[2*k]);
    a_odd_locked :
    assert property (disable iff (!rst_n) odd_locked[2*k+1] == wide[2*k+1] && !odd_locked[2*k]);
  end

endmodule

bind hdp_regs hdp_regs_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .CROSS_TERMS (CROSS_TERMS),
    .WIDE        (hdp_pkg::wide_built(WIDE_MODE, NUM_CHANNELS))
) u_hdp_regs_chk (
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
    .full(cmd.full),
    .chan(u_file.chan),
    .solve_pending(cmd.solve_pending),
    .odd_locked(u_file.odd_locked),
    .chan_idle(cmd.chan_idle),
    .wide(cfg.wide),
    .flush(cfg.flush)
);
