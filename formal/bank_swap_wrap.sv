// Polynomial stage and gain table with the bank-swap rules as immediate assertions for the prover.
module bank_swap_wrap
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 1,
    parameter int unsigned CROSS_TERMS  = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      wr_en,
    input logic                      wr_cross,
    input logic         [       1:0] wr_tap,
    input logic         [NODE_W-1:0] wr_node,
    input hdp_coef_t                 wr_data,
    input logic                      pairing_wr,
    input hdp_pairing_t              pairing,
    input logic                      set_identity,
    input hdp_iq_t                   in_data,
    input hdp_side_t                 in_side
);

  // The rules do not look at the sample values, so the outputs stay open and the prover drops the
  // datapath behind them.
  hdp_iq_t out_data;
  hdp_side_t out_side;
  logic out_sat;
  logic active;
  logic swapped;

  hdp_mpoly_core #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS(CROSS_TERMS),
      .BANKS(2)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .wide(1'b0),
      .wr_en(wr_en),
      .wr_cross(wr_cross),
      .wr_tap(wr_tap),
      .wr_node(wr_node),
      .wr_data(wr_data),
      .pairing_wr(pairing_wr),
      .pairing(pairing),
      .set_identity(set_identity),
      .in_data(in_data),
      .in_side(in_side),
      .out_data(out_data),
      .out_side(out_side),
      .out_sat(out_sat),
      .active(active),
      .swapped(swapped),
      .partner_data('{default: '0}),
      .partner_index('{default: '0}),
      .partner_frac('{default: '0}),
      .partner_select(1'b0),
      .partner_tag(1'b0),
      .partner_identity(2'b11),
      .partner_pairing('{default: PAIRING_NONE}),
      .line_data(),
      .line_index(),
      .line_frac(),
      .head_tag(),
      .identity(),
      .pairing_state()
  );

endmodule

module bank_swap_lut_wrap
  import hdp_pkg::*;
#(
    parameter int unsigned LUT_NODES = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr_valid,
    input logic      [NODE_W-1:0] wr_node,
    input hdp_coef_t              wr_data,
    input logic                   clear,
    input hdp_iq_t                in_data,
    input hdp_side_t              in_side
);

  logic out_sat;
  hdp_tbl_wr_if tbl_wr ();
  hdp_bank_if #(.NUM_CHANNELS(1)) bank ();
  hdp_cfg_if #(.NUM_CHANNELS(1)) cfg ();
  hdp_sample_if in ();
  hdp_sample_if out ();

  assign tbl_wr.valid = wr_valid;
  assign tbl_wr.replica = 1'b0;
  assign tbl_wr.channel = '0;
  assign tbl_wr.stage = STAGE_LUT;
  assign tbl_wr.cross_term = 1'b0;
  assign tbl_wr.tap = '0;
  assign tbl_wr.node = wr_node;
  assign tbl_wr.data = wr_data;
  assign tbl_wr.pairing_wr = 1'b0;
  assign tbl_wr.pairing = PAIRING_NONE;
  assign bank.clear = clear;
  assign cfg.wide = '0;
  assign cfg.flush = '0;
  assign in.data = in_data;
  assign in.side = in_side;

  hdp_lut #(
      .NUM_CHANNELS(1),
      .CHANNEL(0),
      .LUT_NODES(LUT_NODES)
  ) u_lut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .tbl_wr(tbl_wr.dst),
      .bank(bank.lut),
      .in(in.dst),
      .out(out.src),
      .out_sat(out_sat)
  );

endmodule

// SWAP RULES
// One module serves both stages. The prover starts from any state, so checks wait for a reset.
module bank_swap_props #(
    parameter int unsigned ENTRIES = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               select_q,
    input logic               read_bank,
    input logic               swap_tag,
    input logic               swapped_q,
    input logic               write_q,
    input logic               write_bank,
    input logic               write_counts,  // the landing write is inside the table
    input logic [ENTRIES-1:0] write_onehot,
    input logic [        1:0] identity_q,
    input logic [ENTRIES-1:0] written_0,
    input logic [ENTRIES-1:0] written_1,
    input logic               set_identity
);

  logic reset_seen_q = 1'b0;
  logic past_valid_q = 1'b0;
  logic past_read_bank_q;
  logic past_select_q;
  logic past_tag_q;
  logic [1:0] past_identity_q;
  logic past_set_identity_q;
  logic [ENTRIES-1:0] record_q[2];  // entries written since the last reset or clear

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
    if (!rst_n || set_identity) begin
      record_q[0] <= '0;
      record_q[1] <= '0;
    end else if (write_q && write_counts) begin
      record_q[write_bank] <= record_q[write_bank] | write_onehot;
    end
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
      // a bank leaves identity only once every entry has been written since the last clear
      assert (written_0 == record_q[0]);
      assert (written_1 == record_q[1]);
      assert (identity_q[0] || &record_q[0]);
      assert (identity_q[1] || &record_q[1]);
    end
  end

endmodule

// CROSS TAPS
// Every output sample reads its cross tables with the bank, the identity flag and the pairing that its
// memory taps read, one cycle later. The history below carries both to the output register.
module bank_swap_cross_props
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 2,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned POSITION_W = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             set_identity,
    input logic                             rd_bank,
    input logic                             rd_identity,
    input hdp_pairing_t                     pairing_0,
    input hdp_pairing_t                     pairing_1,
    input logic                             pairing_write_q,
    input logic                             wr_bank,
    input logic                             bank_q,
    input logic                             identity_q,
    input logic         [  CROSS_TERMS-1:0] enable_q,
    input logic         [   POSITION_W-1:0] position_q     [CROSS_TERMS],
    input logic                             write_q,
    input logic                             write_bank_q
);

  localparam int unsigned TO_OUTPUT = 8;  // cross read to the output register

  typedef struct packed {
    logic bank;
    logic identity;
    logic [CROSS_TERMS-1:0] enable;
    logic [CROSS_TERMS-1:0][POSITION_W-1:0] position;
  } use_t;

  function automatic use_t expected(input logic bank, input logic identity,
                                    input hdp_pairing_t pairing);
    use_t use_of;
    use_of.bank = bank;
    use_of.identity = identity;
    for (int term = 0; term < CROSS_TERMS; term++) begin
      use_of.enable[term] = pairing[term].enable && 32'(pairing[term].delay) < MEMORY_DEPTH &&
          (pairing[term].offset inside {3'b111, 3'b001, 3'b010, 3'b011});
      use_of.position[term] = use_of.enable[term] ?
          POSITION_W'(32'(pairing[term].delay) + 32'(signed'(pairing[term].offset)) + 1) : '0;
    end
    return use_of;
  endfunction

  use_t memory_use;
  use_t cross_use;
  use_t memory_history_q[TO_OUTPUT+1];
  use_t cross_history_q[TO_OUTPUT];
  logic reset_seen_q = 1'b0;
  logic [3:0] since_reset_q = '0;
  logic past_set_identity_q;
  logic past_bank_q;
  hdp_pairing_t past_pairing_q[2];

  assign memory_use = expected(rd_bank, rd_identity, rd_bank ? pairing_1 : pairing_0);

  always_comb begin
    cross_use.bank = bank_q;
    cross_use.identity = identity_q;
    cross_use.enable = enable_q;
    for (int term = 0; term < CROSS_TERMS; term++) cross_use.position[term] = position_q[term];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
    if (!rst_n) since_reset_q <= '0;
    else if (since_reset_q != '1) since_reset_q <= since_reset_q + 1'b1;
    past_set_identity_q <= set_identity;
    past_bank_q <= rd_bank;
    past_pairing_q[0] <= pairing_0;
    past_pairing_q[1] <= pairing_1;
    memory_history_q[0] <= memory_use;
    cross_history_q[0] <= cross_use;
    for (int stage = 1; stage <= TO_OUTPUT; stage++) memory_history_q[stage] <= memory_history_q[stage-1];
    for (int stage = 1; stage < TO_OUTPUT; stage++) cross_history_q[stage] <= cross_history_q[stage-1];
  end

  always_ff @(posedge clk) begin
    if (reset_seen_q && rst_n && since_reset_q != '0) begin
      // the cross read of an output uses the bank, identity flag and pairing of its memory read
      assert (cross_use == memory_history_q[0]);
      // the same, carried stage by stage to the output register of the stage
      for (int stage = 0; stage < TO_OUTPUT; stage++)
        if (since_reset_q > 4'(stage + 1))
          assert (cross_history_q[stage] == memory_history_q[stage+1]);
      // reset and clear leave both pairings with every term disabled
      if (past_set_identity_q) assert (pairing_0 == PAIRING_NONE && pairing_1 == PAIRING_NONE);
      // the pairing of the bank in use changes only by a clear
      if (!past_set_identity_q)
        assert (past_bank_q ? pairing_1 == past_pairing_q[1] : pairing_0 == past_pairing_q[0]);
      // pairing and cross table writes land in the bank that is not read
      assert (!(pairing_write_q && wr_bank == rd_bank));
      assert (!(write_q && write_bank_q == bank_q));
    end
  end

endmodule

// STORAGE ADDRESSES
// Every array read of a sample carries the bank that the sample reads, and every write the bank it
// lands in, on the top address bit.
module bank_swap_table_props #(
    parameter int unsigned BANKS  = 2,
    parameter int unsigned ADDR_W = 5
) (
    input logic              clk,
    input logic              rd_bank,
    input logic              wr_bank,
    input logic [ADDR_W-1:0] even_rd_addr,
    input logic [ADDR_W-1:0] odd_rd_addr,
    input logic [ADDR_W-1:0] wr_addr
);

  always_ff @(posedge clk) begin
    if (BANKS == 2) begin
      assert (even_rd_addr[ADDR_W-1] == rd_bank);
      assert (odd_rd_addr[ADDR_W-1] == rd_bank);
      assert (wr_addr[ADDR_W-1] == wr_bank);
    end
  end

endmodule

bind hdp_mpoly_core bank_swap_props #(
    .ENTRIES(ENTRIES)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .select_q(select_q),
    .read_bank(read_bank),
    .swap_tag(mag_out.side.swap_poly),
    .swapped_q(swapped_q),
    .write_q(write_q),
    .write_bank(write_bank),
    .write_counts(write_in_range),
    .write_onehot(ENTRIES'(1) << write_entry),
    .identity_q(identity_q),
    .written_0(written_q[0]),
    .written_1(written_q[1]),
    .set_identity(set_identity)
);

bind hdp_lut bank_swap_props #(
    .ENTRIES(LUT_NODES)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .select_q(select_q),
    .read_bank(read_bank),
    .swap_tag(env.side.swap_lut),
    .swapped_q(swapped_q),
    .write_q(write_q),
    .write_bank(write_bank),
    .write_counts(1'b1),
    .write_onehot(LUT_NODES'(1) << write_node_q[$clog2(LUT_NODES)-1:0]),
    .identity_q(identity_q),
    .written_0(written_q[0]),
    .written_1(written_q[1]),
    .set_identity(bank.clear[CHANNEL])
);

bind hdp_lut_table bank_swap_table_props #(
    .BANKS (BANKS),
    .ADDR_W(ARRAY_ADDR_W)
) u_table_props (
    .clk(clk),
    .rd_bank(rd_bank),
    .wr_bank(wr_bank),
    .even_rd_addr(even_rd_addr),
    .odd_rd_addr(odd_rd_addr),
    .wr_addr(wr_addr)
);

bind hdp_mpoly_cross bank_swap_cross_props #(
    .MEMORY_DEPTH(MEMORY_DEPTH),
    .CROSS_TERMS(CROSS_TERMS),
    .POSITION_W(POSITION_W)
) u_cross_props (
    .clk(clk),
    .rst_n(rst_n),
    .set_identity(set_identity),
    .rd_bank(rd_bank),
    .rd_identity(rd_identity),
    .pairing_0(pairing_q[0]),
    .pairing_1(pairing_q[1]),
    .pairing_write_q(pairing_write_q),
    .wr_bank(wr_bank),
    .bank_q(bank_q),
    .identity_q(identity_q),
    .enable_q(enable_q),
    .position_q(position_q),
    .write_q(write_q),
    .write_bank_q(write_bank_q)
);
