// Assertions on the cross taps: one bank and one pairing per output, pairing state, zero terms.
module hdp_mpoly_cross_chk
  import hdp_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned INDEX_DEPTH = 7,
    parameter int unsigned POSITION_W = 3,
    parameter int unsigned TAP_W = SAMPLE_W + COEF_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic set_identity,
    input logic rd_bank,
    input logic rd_identity,
    input logic rd_split,
    input hdp_pairing_t pairing_0,
    input hdp_pairing_t pairing_1,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic pairing_write_q,  // unused by the one-bank replica
    input logic wr_bank,
    input logic write_bank_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic bank_q,
    input logic identity_q,
    input logic [CROSS_TERMS-1:0] enable_q,
    input logic [POSITION_W-1:0] position_q[CROSS_TERMS],
    input logic [NODE_W-1:0] index[INDEX_DEPTH],
    input logic write_q,
    input logic [1:0] write_tap_q,
    input logic [NODE_W-1:0] write_node_q,
    input logic signed [TAP_W-1:0] tap_re[CROSS_TERMS],
    input logic signed [TAP_W-1:0] tap_im[CROSS_TERMS]
);

  localparam int unsigned PRODUCT_DELAY = 5;  // snapshot to product register

  // PAST VALUES
  logic [7:0] settled_q;
  logic past_bank_q;
  logic past_identity_q;
  logic past_set_identity_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic past_split_q;  // unused by the one-bank replica
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  hdp_pairing_t past_read_pairing_q;  // terms at or above CROSS_TERMS are not built
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  hdp_pairing_t past_pairing_q[2];  // the one-bank replica has no shadow pairing
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CROSS_TERMS-1:0] enable_history_q[PRODUCT_DELAY];
  logic identity_history_q[PRODUCT_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) settled_q <= '0;
    else if (settled_q != '1) settled_q <= settled_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    past_bank_q <= rd_bank;
    past_identity_q <= rd_identity;
    past_set_identity_q <= set_identity && rst_n;
    past_split_q <= rd_split;
    past_read_pairing_q <= rd_bank ? pairing_1 : pairing_0;
    past_pairing_q[0] <= pairing_0;
    past_pairing_q[1] <= pairing_1;
    enable_history_q[0] <= enable_q;
    identity_history_q[0] <= identity_q;
    for (int unsigned stage = 1; stage < PRODUCT_DELAY; stage++) begin
      enable_history_q[stage]   <= enable_history_q[stage-1];
      identity_history_q[stage] <= identity_history_q[stage-1];
    end
  end

  // TERM DECODE
  function automatic logic legal(input hdp_xterm_t xterm);
    return xterm.enable && 32'(xterm.delay) < MEMORY_DEPTH &&
        (xterm.offset inside {3'b111, 3'b001, 3'b010, 3'b011});
  endfunction

  function automatic int position_of(input logic [XTERM_DELAY_W-1:0] delay,
                                     input logic signed [XTERM_OFFSET_W-1:0] offset);
    return int'(delay) + int'(offset) + 1;
  endfunction

  // ONE BANK PER OUTPUT
  // The cross taps read one cycle after the memory taps of the same output, with the bank, the
  // identity flag and the pairing that those memory taps saw.
  bank_of_memory_taps :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 |->
      bank_q == past_bank_q && identity_q == past_identity_q)
  else $error("cross taps read another bank than the memory taps of the same output");

  for (genvar term = 0; term < CROSS_TERMS; term++) begin : g_term
    pairing_of_memory_bank :
    assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 |->
        enable_q[term] == legal(
        past_read_pairing_q[term]
    ) && (!enable_q[term] || 32'(position_q[term]) == position_of(
        past_read_pairing_q[term].delay, past_read_pairing_q[term].offset
    )))
    else $error("cross term read with a pairing other than that of the output's bank");

    disabled_term_zero :
    assert property (@(posedge clk) disable iff (!rst_n) settled_q > 8'(PRODUCT_DELAY + 1) &&
        !enable_history_q[PRODUCT_DELAY-1][term] |-> tap_re[term] == '0 && tap_im[term] == '0)
    else $error("disabled cross term contributes");

    identity_zero :
    assert property (@(posedge clk) disable iff (!rst_n) settled_q > 8'(PRODUCT_DELAY + 1) &&
        identity_history_q[PRODUCT_DELAY-1] |-> tap_re[term] == '0 && tap_im[term] == '0)
    else $error("cross term of an identity bank contributes");
  end

  // PAIRING STATE
  cleared_all_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 && past_set_identity_q |->
      pairing_0 == PAIRING_NONE && pairing_1 == PAIRING_NONE);

  if (BANKS == 2) begin : g_two_banks
    pairing_in_use_by_clear_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q != '0 && !past_set_identity_q && !past_split_q |->
        (past_bank_q ? pairing_1 == past_pairing_q[1] : pairing_0 == past_pairing_q[0]))
    else $error("pairing of the bank in use changed");

    // While the odd lane of a pair already reads the new bank, the even lane writes the bank it
    // reads itself for the last time.
    pairing_write_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        pairing_write_q && !rd_split |-> wr_bank != rd_bank);

    table_write_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q != '0 && write_q && !past_split_q |-> write_bank_q != bank_q)
    else $error("cross table write into the bank being read");
  end

  // WRITTEN NODES
  // The cross taps see a clear one cycle after the memory taps, so our record empties a cycle later.
  logic [POLY_NODES-1:0] written_q[2][CROSS_TERMS];

  always_ff @(posedge clk) begin
    if (!rst_n || past_set_identity_q) written_q <= '{default: '{default: '0}};
    else if (write_q)
      for (int unsigned term = 0; term < CROSS_TERMS; term++)
      if (32'(write_tap_q) == term) written_q[write_bank_q][term][write_node_q] <= 1'b1;
  end

  for (genvar term = 0; term < CROSS_TERMS; term++) begin : g_read
    logic [NODE_W-1:0] node;

    assign node = index[position_q[term]];

    read_only_written :
    assert property (@(posedge clk) disable iff (!rst_n) enable_q[term] && !identity_q |->
        written_q[bank_q][term][node] && written_q[bank_q][term][node+1'b1])
    else $error("cross read of a node never written into a bank that is not identity");
  end

endmodule

bind hdp_mpoly_cross hdp_mpoly_cross_chk #(
    .BANKS(BANKS),
    .MEMORY_DEPTH(MEMORY_DEPTH),
    .CROSS_TERMS(CROSS_TERMS),
    .INDEX_DEPTH(INDEX_DEPTH),
    .POSITION_W(POSITION_W),
    .TAP_W(TAP_W)
) u_mpoly_cross_chk (
    .clk(clk),
    .rst_n(rst_n),
    .set_identity(set_identity),
    .rd_bank(rd_bank),
    .rd_identity(rd_identity),
    .rd_split(rd_split),
    .pairing_0(pairing_q[0]),
    .pairing_1(pairing_q[1]),
    .pairing_write_q(pairing_write_q),
    .wr_bank(wr_bank),
    .write_bank_q(write_bank_q),
    .bank_q(bank_q),
    .identity_q(identity_q),
    .enable_q(enable_q),
    .position_q(position_q),
    .index(index),
    .write_q(write_q),
    .write_tap_q(write_tap_q),
    .write_node_q(write_node_q),
    .tap_re(tap_re),
    .tap_im(tap_im)
);
