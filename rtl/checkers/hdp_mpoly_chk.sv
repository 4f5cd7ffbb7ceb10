// Assertions on the polynomial bank swap, shadow writes, latency and sideband.
module hdp_mpoly_chk
  import hdp_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 0,
    parameter bit WIDE_MODE = 1'b0,
    parameter bit ODD_LANE = 1'b0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   select_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                   read_bank,                   // unused by the one-bank replica
    input logic                   swap_tag,
    input logic                   swapped_q,
    input logic                   write_q,
    input logic                   write_bank,
    input logic                   write_cross,                 // constant low without cross terms
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [       1:0] write_tap,
    input logic      [NODE_W-1:0] write_node,
    input logic                   set_identity,
    input logic      [       1:0] identity,
    input logic      [NODE_W-1:0] read_index  [MEMORY_DEPTH],
    input hdp_side_t              in_side,
    input hdp_side_t              out_side,
    input logic                   out_sat,

    // partner lane of a wide pair
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               wide,
    input logic               partner_select,
    input logic               partner_tag,
    input logic         [1:0] partner_identity,
    input hdp_pairing_t       pairing         [2],
    input hdp_pairing_t       partner_pairing [2]
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned LATENCY = lat_mpoly(CROSS_TERMS);
  localparam int unsigned TABLES = MEMORY_DEPTH + CROSS_TERMS;

  // CYCLES SINCE RESET
  logic [7:0] settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_q <= '0;
    else if (settled_q != '1) settled_q <= settled_q + 1'b1;
  end

  // SIDEBAND HISTORY
  hdp_side_t history_q[LATENCY];

  always_ff @(posedge clk) begin
    history_q[0] <= in_side;
    for (int unsigned stage = 1; stage < LATENCY; stage++) history_q[stage] <= history_q[stage-1];
  end

  // BANK SELECT
  select_only_on_tag :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      select_q
  ) && $past(
      rst_n
  ) |-> $past(
      swap_tag
  ))
  else $error("polynomial bank select changed without a tagged sample");

  swapped_marks_change :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 |-> swapped_q == $changed(
      select_q
  ));

  // SHADOW WRITES
  if (BANKS == 2) begin : g_two_banks
    read_follows_tag :
    assert property (@(posedge clk) disable iff (!rst_n) read_bank == (select_q ^ swap_tag));

    // A paired even lane writes the bank that the odd lane does not read, which at an odd swap
    // sample is the bank it reads itself for the last time.
    if (WIDE_MODE && !ODD_LANE) begin : g_pair_shadow
      shadow_write_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_q |-> write_bank != (wide ? partner_select ^ partner_tag : read_bank))
      else $error("polynomial write into the bank being read");
    end else begin : g_shadow
      shadow_write_only :
      assert property (@(posedge clk) disable iff (!rst_n) write_q |-> write_bank != read_bank)
      else $error("polynomial write into the bank being read");
    end

    // PAIRED LANES
    if (WIDE_MODE) begin : g_pair
      logic wide_q;
      logic paired;
      logic split;

      always_ff @(posedge clk) wide_q <= wide && rst_n;

      assign paired = wide && wide_q;
      assign split  = read_bank != (partner_select ^ partner_tag);

      split_only_ahead_of_odd_swap :
      assert property (@(posedge clk) disable iff (!rst_n) paired && split |->
          (ODD_LANE ? swap_tag && !partner_tag : partner_tag && !swap_tag))
      else $error("paired lanes read different banks outside an odd swap sample");

      selects_meet :
      assert property (@(posedge clk) disable iff (!rst_n)
          paired && select_q != partner_select |=> select_q == partner_select)
      else $error("paired lanes kept different bank selects");

      even_lane_follows :
      assert property (@(posedge clk) disable iff (!rst_n) paired && split |=>
          !split && (ODD_LANE ? partner_tag && !swap_tag : swap_tag && !partner_tag))
      else $error("even lane did not take the new bank in the cycle after an odd swap sample");

      write_bank_shared :
      assert property (@(posedge clk) disable iff (!rst_n) paired && write_q |->
          write_bank == !(ODD_LANE ? read_bank : partner_select ^ partner_tag))
      else $error("paired lanes write different banks");

      write_in_last_use :
      assert property (@(posedge clk) disable iff (!rst_n)
          paired && write_q && write_bank == read_bank |=> read_bank != $past(read_bank))
      else $error("polynomial write into a bank that is read again");

      identity_equal :
      assert property (@(posedge clk) disable iff (!rst_n) paired |-> identity == partner_identity)
      else $error("paired lanes have different identity flags");

      pairing_equal :
      assert property (@(posedge clk) disable iff (!rst_n)
          paired |-> pairing[0] == partner_pairing[0] && pairing[1] == partner_pairing[1])
      else $error("paired lanes have different cross-term pairings");
    end
  end else begin : g_one_bank
    never_swaps :
    assert property (@(posedge clk) disable iff (!rst_n) !select_q && !swapped_q);
  end

  // WRITTEN NODES
  // Our own record of the nodes written into each bank of each table since the last reset or
  // identity setting, memory taps first and cross tables after them. Every memory tap of one output
  // reads the same bank in the same cycle.
  logic [POLY_NODES-1:0] written_q[2][TABLES];

  always_ff @(posedge clk) begin
    if (!rst_n || set_identity) written_q <= '{default: '{default: '0}};
    else if (write_q)
      for (int unsigned table_index = 0; table_index < TABLES; table_index++)
      if (table_index < MEMORY_DEPTH ?
          (CROSS_TERMS == 0 || !write_cross) && 32'(write_tap) == table_index :
          write_cross && 32'(write_tap) == table_index - MEMORY_DEPTH)
        written_q[write_bank][table_index][write_node] <= 1'b1;
  end

  for (genvar tap = 0; tap < MEMORY_DEPTH; tap++) begin : g_tap
    read_only_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        !identity[read_bank] |-> written_q[read_bank][tap][read_index[tap]] &&
        written_q[read_bank][tap][read_index[tap]+1'b1])
    else $error("polynomial read of a node never written into a bank that is not identity");
  end

  // IDENTITY FLAGS
  logic [1:0] all_written;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      all_written[bank] = 1'b1;
      for (int unsigned table_index = 0; table_index < TABLES; table_index++)
      all_written[bank] = all_written[bank] && &written_q[bank][table_index];
    end
  end

  identity_until_written :
  assert property (@(posedge clk) disable iff (!rst_n) (identity[0] || all_written[0]) &&
      (identity[1] || all_written[1]))
  else $error("polynomial bank left identity before every node was written");

  // The one-bank replica reads the bank it is loading, so only two banks keep the flag in use.
  if (BANKS == 2) begin : g_flag_in_use
    logic past_bank_q;
    logic past_in_use_q;  // identity flag of the bank read in the previous cycle

    always_ff @(posedge clk) begin
      past_bank_q   <= read_bank;
      past_in_use_q <= identity[read_bank];
    end

    identity_in_use_by_clear_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!set_identity && !swap_tag) ##1 (!wide || read_bank == past_bank_q) |->
        identity[past_bank_q] == past_in_use_q);
  end

  // LATENCY AND SIDEBAND
  sideband_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q > 8'(LATENCY) |-> out_side == history_q[LATENCY-1])
  else $error("polynomial sideband lost or latency changed");

  clip_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat |-> out_side.valid);

endmodule

bind hdp_mpoly_core hdp_mpoly_chk #(
    .BANKS(BANKS),
    .MEMORY_DEPTH(MEMORY_DEPTH),
    .CROSS_TERMS(CROSS_TERMS),
    .WIDE_MODE(WIDE_MODE),
    .ODD_LANE(ODD_LANE)
) u_mpoly_chk (
    .clk(clk),
    .rst_n(rst_n),
    .select_q(select_q),
    .read_bank(read_bank),
    .swap_tag(mag_out.side.swap_poly),
    .swapped_q(swapped_q),
    .write_q(write_q),
    .write_bank(write_bank),
    .write_cross(write_cross_q),
    .write_tap(write_tap_q),
    .write_node(write_node_q),
    .set_identity(set_identity),
    .identity(identity_q),
    .read_index(index_tap),
    .in_side(in_side),
    .out_side(out_side),
    .out_sat(out_sat),
    .wide(wide),
    .partner_select(partner_select),
    .partner_tag(partner_tag),
    .partner_identity(partner_identity),
    .pairing(pairing_state),
    .partner_pairing(partner_pairing)
);
