// Both polynomial lanes of one wide transmitter, with the wide swap rules as immediate assertions.
module bank_swap_wide_wrap
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 2,
    parameter int unsigned CROSS_TERMS  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // mode change, both lanes

    // table writes as the solver presents them
    input logic                      wr_valid,
    input logic                      wr_replica,
    input logic                      wr_channel,  // 1 addresses the odd lane on its own
    input logic                      wr_poly,
    input logic                      wr_cross,
    input logic         [       1:0] wr_tap,
    input logic         [NODE_W-1:0] wr_node,
    input hdp_coef_t                 wr_data,
    input logic                      pairing_wr,
    input hdp_pairing_t              pairing,
    input logic         [       1:0] clear,

    // abstract ingress
    input logic    beat_valid,
    input logic    tdd,
    input logic    tag,         // the beat holds swap sample T
    input logic    tag_odd,     // T is odd, so the even sample of the beat is T-1
    input hdp_iq_t even_data,
    input hdp_iq_t odd_data
);

  localparam int unsigned LANES_BUILT = 2;
  localparam int unsigned LAT_READ = LAT_MAG;  // stage input to the table read
  localparam int unsigned ENTRIES = (MEMORY_DEPTH + CROSS_TERMS) * POLY_NODES;
  localparam bit HAS_CROSS = CROSS_TERMS > 0;

  // INTERFACES
  hdp_tbl_wr_if tbl_wr ();
  hdp_bank_if #(.NUM_CHANNELS(LANES_BUILT)) bank ();
  hdp_cfg_if #(.NUM_CHANNELS(LANES_BUILT)) cfg ();
  hdp_sample_if lane_in[LANES_BUILT] ();
  hdp_sample_if lane_out[LANES_BUILT] ();
  hdp_mpoly_link_if #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) mpoly_link[LANES_BUILT] ();

  assign tbl_wr.valid = wr_valid;
  assign tbl_wr.replica = wr_replica;
  assign tbl_wr.channel = CHANNEL_W'(wr_channel);
  assign tbl_wr.stage = wr_poly ? STAGE_POLY : STAGE_LUT;
  assign tbl_wr.cross_term = wr_cross;
  assign tbl_wr.tap = wr_tap;
  assign tbl_wr.node = wr_node;
  assign tbl_wr.data = wr_data;
  assign tbl_wr.pairing_wr = pairing_wr;
  assign tbl_wr.pairing = pairing;

  assign bank.clear = clear;

  assign cfg.glob = '0;
  assign cfg.chan = '0;
  assign cfg.wide = '1;
  assign cfg.flush = {LANES_BUILT{flush}};

  // ABSTRACT INGRESS
  // A swap for sample T is tagged on beat T/2. For an even T both lanes swap on that beat. For an odd
  // T the odd lane swaps there and the even lane in the next cycle, valid or gap, so no tag can
  // follow an odd one directly. An odd T only comes from COMMIT at=sample, which needs a valid beat.
  logic odd_pending_q;
  logic [LANES_BUILT-1:0] lane_tag;

  assign lane_tag[1] = tag;
  assign lane_tag[0] = (tag && !tag_odd) || odd_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) odd_pending_q <= 1'b0;
    else odd_pending_q <= tag && tag_odd;
  end

  always_comb begin
    assume (!(tag && odd_pending_q));
    assume (!(tag && tag_odd && !beat_valid));
  end

  assign lane_in[0].data = even_data;
  assign lane_in[1].data = odd_data;

  // LANES
  for (genvar lane = 0; lane < LANES_BUILT; lane++) begin : g_lane
    hdp_side_t side;
    logic out_sat;

    assign side.valid = beat_valid;
    assign side.tdd = tdd;
    assign side.swap_lut = 1'b0;
    assign side.swap_poly = lane_tag[lane];
    assign lane_in[lane].side = side;

    hdp_mpoly #(
        .NUM_CHANNELS(LANES_BUILT),
        .CHANNEL(lane),
        .MEMORY_DEPTH(MEMORY_DEPTH),
        .CROSS_TERMS(CROSS_TERMS),
        .WIDE_MODE(1)
    ) u_mpoly (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.unit),
        .tbl_wr(tbl_wr.dst),
        .bank(bank.poly),
        .in(lane_in[lane].dst),
        .in_sat(1'b0),
        .out(lane_out[lane].src),
        .out_sat(out_sat),
        .link_out(mpoly_link[lane].src),
        .link_in(mpoly_link[lane^1].dst)
    );
  end

  // REFERENCE
  // The pair counts its swaps in epoch_q. Sample 2t+L of the tagged beat t is at or after T when L
  // is at least the parity of T, and every sample of a later beat is, so each entry carries the bank
  // that each lane's sample must read.
  typedef struct packed {
    logic valid;
    logic [LANES_BUILT-1:0] tag;
    logic [LANES_BUILT-1:0] bank;
  } entry_t;

  logic epoch_q;
  entry_t entry;
  entry_t history_q[LAT_READ];
  logic [LANES_BUILT-1:0] last_read_q;  // bank of the last sample read in each lane
  logic reset_seen_q = 1'b0;
  logic live_q = 1'b0;  // the previous cycle was neither reset nor flush
  logic flushed_q;
  logic flush_seen_q;

  assign entry.valid = beat_valid;
  assign entry.tag = lane_tag;
  assign entry.bank[0] = epoch_q ^ (tag && !tag_odd);
  assign entry.bank[1] = epoch_q ^ tag;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
    live_q <= rst_n && !flush && reset_seen_q;
    flushed_q <= rst_n && flush;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      epoch_q <= 1'b0;
      history_q <= '{default: '0};
      last_read_q <= '0;
    end else begin
      epoch_q <= epoch_q ^ tag;
      history_q[0] <= entry;
      for (int stage = 1; stage < LAT_READ; stage++) history_q[stage] <= history_q[stage-1];
      last_read_q <= history_q[LAT_READ-1].bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flush_seen_q <= 1'b0;
    else if (flush) flush_seen_q <= 1'b1;
  end

  // LANE STATE
  logic [LANES_BUILT-1:0] select;
  logic [LANES_BUILT-1:0] read_bank;
  logic [LANES_BUILT-1:0][1:0] identity;
  logic [LANES_BUILT-1:0][1:0][ENTRIES-1:0] written;
  logic [LANES_BUILT-1:0] write;
  logic [LANES_BUILT-1:0] write_bank;
  logic [LANES_BUILT-1:0] set_identity;
  logic [LANES_BUILT-1:0][NODE_W+3:0] write_place;  // cross flag, tap and node
  hdp_coef_t write_data[LANES_BUILT];
  hdp_side_t mag_side[LANES_BUILT][LAT_READ];

  for (genvar lane = 0; lane < LANES_BUILT; lane++) begin : g_probe
    assign select[lane] = g_lane[lane].u_mpoly.u_core.select_q;
    assign read_bank[lane] = g_lane[lane].u_mpoly.u_core.read_bank;
    assign identity[lane] = g_lane[lane].u_mpoly.u_core.identity_q;
    assign written[lane][0] = g_lane[lane].u_mpoly.u_core.written_q[0];
    assign written[lane][1] = g_lane[lane].u_mpoly.u_core.written_q[1];
    assign write[lane] = g_lane[lane].u_mpoly.u_core.write_q;
    assign write_bank[lane] = g_lane[lane].u_mpoly.u_core.write_bank;
    assign set_identity[lane] = g_lane[lane].u_mpoly.u_core.set_identity;
    assign write_place[lane] = {
      g_lane[lane].u_mpoly.u_core.write_cross_q,
      g_lane[lane].u_mpoly.u_core.write_tap_q,
      g_lane[lane].u_mpoly.u_core.write_node_q
    };
    assign write_data[lane] = g_lane[lane].u_mpoly.u_core.write_data_q;
    assign mag_side[lane] = g_lane[lane].u_mpoly.u_core.u_mag.side_q;
  end

  logic [LANES_BUILT-1:0] past_read_bank_q;
  logic [LANES_BUILT-1:0] past_write_q;
  logic [LANES_BUILT-1:0] past_write_bank_q;
  logic [LANES_BUILT-1:0][1:0] past_identity_q;
  logic [LANES_BUILT-1:0] past_set_identity_q;
  logic past_split_q;

  always_ff @(posedge clk) begin
    past_read_bank_q <= read_bank;
    past_write_q <= write;
    past_write_bank_q <= write_bank;
    past_identity_q <= identity;
    past_set_identity_q <= set_identity;
    past_split_q <= select[0] != select[1];
  end

  // SWAP TIMING
  always_ff @(posedge clk) begin
    if (reset_seen_q) begin
      // tags and valid flags reach the read as they entered
      for (int lane = 0; lane < LANES_BUILT; lane++)
      for (int stage = 0; stage < LAT_READ; stage++) begin
        assert (mag_side[lane][stage].swap_poly == history_q[stage].tag[lane]);
        assert (mag_side[lane][stage].valid == history_q[stage].valid);
      end

      // reference invariants
      assert (history_q[0].bank[0] == (epoch_q ^ odd_pending_q));
      assert (history_q[0].bank[1] == epoch_q);
      assert ((history_q[0].tag == 2'b10) == odd_pending_q);
      for (int stage = 0; stage < LAT_READ; stage++) begin
        if (stage > 0) begin
          assert (history_q[stage-1].bank == (history_q[stage].bank ^ history_q[stage-1].tag));
          if (history_q[stage].tag == 2'b10) assert (history_q[stage-1].tag == 2'b01);
        end
        if (history_q[stage].bank[0] != history_q[stage].bank[1])
          assert (history_q[stage].tag == 2'b10);
      end
      if (last_read_q[0] != last_read_q[1]) assert (history_q[LAT_READ-1].tag == 2'b01);

      // samples before T read the old bank and samples from T on the new one, in both lanes
      assert (read_bank == history_q[LAT_READ-1].bank);
      assert (select == last_read_q);

      // the lanes read different banks only on the beat of an odd T, and their selects differ for
      // one cycle at most
      if (read_bank[0] != read_bank[1]) assert (history_q[LAT_READ-1].tag == 2'b10);
      if (live_q) assert (!(past_split_q && select[0] != select[1]));
    end
  end

  // SHARED BANKS
  // Both lanes hold the same flags, records and pairings, and every write lands in the same bank of
  // both. The even lane may then be reading that bank for the last time, which is safe because a
  // read of the address being written returns the old word.
  always_ff @(posedge clk) begin
    if (reset_seen_q) begin
      assert (identity[0] == identity[1]);
      assert (written[0] == written[1]);
      assert (write[0] == write[1]);
      if (write[0]) begin
        assert (write_bank[0] == write_bank[1]);
        assert (write_place[0] == write_place[1]);
        assert (write_data[0] == write_data[1]);
      end

      for (int lane = 0; lane < LANES_BUILT; lane++) begin
        // a bank leaves identity only once every node of every table has been written
        assert (identity[lane][0] || &written[lane][0]);
        assert (identity[lane][1] || &written[lane][1]);

        if (live_q) begin
          // a bank is written while read only in its last cycle of use
          if (past_write_q[lane] && past_write_bank_q[lane] == past_read_bank_q[lane])
            assert (read_bank[lane] != past_read_bank_q[lane]);

          // the flag of a bank still in use changes only by a clear
          if (!past_set_identity_q[lane] && read_bank[lane] == past_read_bank_q[lane])
            assert (identity[lane][read_bank[lane]] == past_identity_q[lane][read_bank[lane]]);
        end

        // the flush of a mode change leaves the banks as reset does
        if (flushed_q) begin
          assert (select[lane] == 1'b0);
          assert (identity[lane] == 2'b11);
          assert (written[lane][0] == '0 && written[lane][1] == '0);
        end
      end
    end
  end

  // CROSS TAPS
  // The cross taps of an output read one cycle after its memory taps, with the bank, the identity
  // flag and the pairing taken at the memory read.
  if (HAS_CROSS) begin : g_cross_props
    hdp_pairing_t pairing_of[LANES_BUILT][2];
    logic [LANES_BUILT-1:0] cross_bank;
    logic [LANES_BUILT-1:0] cross_identity;
    logic [LANES_BUILT-1:0][CROSS_TERMS-1:0] cross_enable;
    logic [LANES_BUILT-1:0] cross_write;
    logic [LANES_BUILT-1:0] cross_write_bank;

    for (genvar lane = 0; lane < LANES_BUILT; lane++) begin : g_probe
      assign pairing_of[lane][0] = g_lane[lane].u_mpoly.u_core.g_cross.u_cross.pairing_q[0];
      assign pairing_of[lane][1] = g_lane[lane].u_mpoly.u_core.g_cross.u_cross.pairing_q[1];
      assign cross_bank[lane] = g_lane[lane].u_mpoly.u_core.g_cross.u_cross.bank_q;
      assign cross_identity[lane] = g_lane[lane].u_mpoly.u_core.g_cross.u_cross.identity_q;
      assign cross_enable[lane] = g_lane[lane].u_mpoly.u_core.g_cross.u_cross.enable_q;
      assign cross_write[lane] = g_lane[lane].u_mpoly.u_core.g_cross.u_cross.write_q;
      assign cross_write_bank[lane] = g_lane[lane].u_mpoly.u_core.g_cross.u_cross.write_bank_q;
    end

    function automatic logic [CROSS_TERMS-1:0] enabled(input hdp_pairing_t terms);
      for (int term = 0; term < CROSS_TERMS; term++)
      enabled[term] = terms[term].enable && 32'(terms[term].delay) < MEMORY_DEPTH &&
          (terms[term].offset inside {3'b111, 3'b001, 3'b010, 3'b011});
    endfunction

    logic [LANES_BUILT-1:0] past_cross_write_q;
    logic [LANES_BUILT-1:0] past_cross_write_bank_q;
    logic [LANES_BUILT-1:0] past_cross_bank_q;
    logic [LANES_BUILT-1:0][CROSS_TERMS-1:0] past_enabled_q;
    hdp_pairing_t past_pairing_q[LANES_BUILT][2];

    always_ff @(posedge clk) begin
      past_cross_write_q <= cross_write;
      past_cross_write_bank_q <= cross_write_bank;
      past_cross_bank_q <= cross_bank;
      for (int lane = 0; lane < LANES_BUILT; lane++) begin
        past_enabled_q[lane] <= enabled(pairing_of[lane][read_bank[lane]]);
        past_pairing_q[lane] <= pairing_of[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (reset_seen_q) begin
        assert (pairing_of[0][0] == pairing_of[1][0] && pairing_of[0][1] == pairing_of[1][1]);
        assert (cross_write[0] == cross_write[1]);
        if (cross_write[0]) assert (cross_write_bank[0] == cross_write_bank[1]);

        for (int lane = 0; lane < LANES_BUILT; lane++) begin
          if (live_q) begin
            assert (cross_bank[lane] == past_read_bank_q[lane]);
            assert (cross_identity[lane] == past_identity_q[lane][past_read_bank_q[lane]]);
            assert (cross_enable[lane] == past_enabled_q[lane]);

            if (past_cross_write_q[lane] &&
                past_cross_write_bank_q[lane] == past_cross_bank_q[lane])
              assert (cross_bank[lane] != past_cross_bank_q[lane]);

            if (!past_set_identity_q[lane] && read_bank[lane] == past_read_bank_q[lane])
              assert (pairing_of[lane][read_bank[lane]] ==
                      past_pairing_q[lane][read_bank[lane]]);
          end

          if (flushed_q)
            assert (pairing_of[lane][0] == PAIRING_NONE && pairing_of[lane][1] == PAIRING_NONE);
        end

        // reachability of the case the shared write bank exists for
        cover (cross_write[0] && cross_write_bank[0] == cross_bank[0]);
      end
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (reset_seen_q) begin
      cover (write[0] && write_bank[0] == read_bank[0] && read_bank[0] != read_bank[1]);
      cover (select[0] != select[1] && history_q[LAT_READ-1].valid == 1'b0);
      cover (flush_seen_q && select == 2'b11);
    end
  end

endmodule

// STORAGE ADDRESSES
// Every array read carries the bank of its sample, and every write the bank it lands in, on the top
// address bit.
module bank_swap_wide_table_props #(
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

bind hdp_lut_table bank_swap_wide_table_props #(
    .BANKS (BANKS),
    .ADDR_W(ARRAY_ADDR_W)
) u_wide_table_props (
    .clk(clk),
    .rd_bank(rd_bank),
    .wr_bank(wr_bank),
    .even_rd_addr(even_rd_addr),
    .odd_rd_addr(odd_rd_addr),
    .wr_addr(wr_addr)
);
