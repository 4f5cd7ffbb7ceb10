// Assertions on the gain-table bank swap, shadow writes, latency and sideband.
module hdp_lut_chk
  import hdp_pkg::*;
#(
    parameter int unsigned NODES = 32
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          select_q,
    input logic                          read_bank,
    input logic                          swap_tag,
    input logic                          swapped_q,
    input logic                          write_q,
    input logic                          write_bank,
    input logic      [$clog2(NODES)-1:0] write_node,
    input logic                          clear,
    input logic      [              1:0] identity,
    input logic      [$clog2(NODES)-1:0] read_index,
    input hdp_side_t                     in_side,
    input hdp_side_t                     out_side,
    input logic                          out_sat
);

  // CYCLES SINCE RESET
  logic [7:0] settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_q <= '0;
    else if (settled_q != '1) settled_q <= settled_q + 1'b1;
  end

  // SIDEBAND HISTORY
  hdp_side_t history_q[LAT_LUT];

  always_ff @(posedge clk) begin
    history_q[0] <= in_side;
    for (int unsigned stage = 1; stage < LAT_LUT; stage++) history_q[stage] <= history_q[stage-1];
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
  else $error("gain-table bank select changed without a tagged sample");

  read_follows_tag :
  assert property (@(posedge clk) disable iff (!rst_n) read_bank == (select_q ^ swap_tag));

  swapped_marks_change :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q != '0 |-> swapped_q == $changed(
      select_q
  ));

  // SHADOW WRITES
  shadow_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) write_q |-> write_bank != read_bank)
  else $error("gain-table write into the bank being read");

  // WRITTEN NODES
  // Our own record of the nodes written into each bank since the last reset or clear.
  logic [NODES-1:0] written_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) written_q <= '{default: '0};
    else if (write_q) written_q[write_bank][write_node] <= 1'b1;
  end

  read_only_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !identity[read_bank] |-> written_q[read_bank][read_index] && written_q[read_bank][read_index+1'b1])
  else $error("gain-table read of a node never written into a bank that is not identity");

  // IDENTITY FLAGS
  identity_until_written :
  assert property (@(posedge clk) disable iff (!rst_n) (identity[0] || &written_q[0]) &&
      (identity[1] || &written_q[1]))
  else $error("gain-table bank left identity before every node was written");

  logic past_bank_q;
  logic past_in_use_q;  // identity flag of the bank read in the previous cycle

  always_ff @(posedge clk) begin
    past_bank_q   <= read_bank;
    past_in_use_q <= identity[read_bank];
  end

  identity_in_use_by_clear_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && !swap_tag |=> identity[past_bank_q] == past_in_use_q);

  // LATENCY AND SIDEBAND
  sideband_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q > 8'(LAT_LUT) |-> out_side == history_q[LAT_LUT-1])
  else $error("gain-table sideband lost or latency changed");

  clip_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat |-> out_side.valid);

endmodule

bind hdp_lut hdp_lut_chk #(
    .NODES(LUT_NODES)
) u_lut_chk (
    .clk(clk),
    .rst_n(lane_rst_n),
    .select_q(select_q),
    .read_bank(read_bank),
    .swap_tag(env.side.swap_lut),
    .swapped_q(swapped_q),
    .write_q(write_q),
    .write_bank(write_bank),
    .write_node(write_node_q[$clog2(LUT_NODES)-1:0]),
    .clear(clear),
    .identity(identity_q),
    .read_index(env.index[$clog2(LUT_NODES)-1:0]),
    .in_side(in.side),
    .out_side(out.side),
    .out_sat(out_sat)
);
