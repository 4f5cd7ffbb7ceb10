// Small polynomial stage with the bank-swap rules as immediate assertions for the prover.
module bank_swap_wrap
  import hdp_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   wr_en,
    input  logic      [       1:0] wr_tap,
    input  logic      [NODE_W-1:0] wr_node,
    input  hdp_coef_t              wr_data,
    input  logic                   set_identity,
    input  hdp_iq_t                in_data,
    input  hdp_side_t              in_side,
    output hdp_iq_t                out_data,
    output logic                   out_sat
);

  hdp_side_t out_side;
  logic active;
  logic swapped;

  hdp_mpoly_core #(
      .MEMORY_DEPTH(1),
      .BANKS(2)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en),
      .wr_tap(wr_tap),
      .wr_node(wr_node),
      .wr_data(wr_data),
      .set_identity(set_identity),
      .in_data(in_data),
      .in_side(in_side),
      .out_data(out_data),
      .out_side(out_side),
      .out_sat(out_sat),
      .active(active),
      .swapped(swapped)
  );

endmodule

module bank_swap_props (
    input logic       clk,
    input logic       rst_n,
    input logic       select_q,
    input logic       read_bank,
    input logic       swap_tag,
    input logic       swapped_q,
    input logic       write_q,
    input logic       write_bank,
    input logic [1:0] identity_q,
    input logic       set_identity
);

  logic reset_seen_q = 1'b0;  // the prover starts from any state, so checks wait for a reset
  logic past_valid_q = 1'b0;
  logic past_read_bank_q;
  logic past_select_q;
  logic past_tag_q;
  logic [1:0] past_identity_q;
  logic past_set_identity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
    past_valid_q <= rst_n && reset_seen_q;
    past_read_bank_q <= read_bank;
    past_select_q <= select_q;
    past_tag_q <= swap_tag;
    past_identity_q <= identity_q;
    past_set_identity_q <= set_identity;
  end

  always_ff @(posedge clk) begin
    if (past_valid_q && rst_n) begin
      // select changes only on a tagged sample, and every tag flips it
      assert (select_q == (past_select_q ^ past_tag_q));
      assert (swapped_q == (select_q != past_select_q));
      // the tagged sample and later ones read the new bank
      assert (read_bank == (select_q ^ swap_tag));
      // a shadow write never lands in the bank being read
      assert (!(write_q && write_bank == read_bank));
      // the identity flag of the bank in use changes only by a clear
      if (!past_set_identity_q && !past_tag_q)
        assert (identity_q[past_read_bank_q] == past_identity_q[past_read_bank_q]);
    end
  end

endmodule

bind hdp_mpoly_core bank_swap_props u_props (
    .clk(clk),
    .rst_n(rst_n),
    .select_q(select_q),
    .read_bank(read_bank),
    .swap_tag(mag_out.side.swap_poly),
    .swapped_q(swapped_q),
    .write_q(write_q),
    .write_bank(write_bank),
    .identity_q(identity_q),
    .set_identity(set_identity)
);
