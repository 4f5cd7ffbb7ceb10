// Harness that runs the gain table, polynomial stage and protection of one wide pair.
module hdp_pair_tb
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS  = 2,
    parameter int unsigned LUT_NODES    = 32,
    parameter int unsigned WIDE_MODE    = 1
) (
    input logic clk,
    input logic rst_n,
    input logic wide,
    input logic flush,  // pulse, both lanes
    input logic [LANES-1:0] clear,

    // samples, lane 0 in the low half
    input logic [LANES*2*SAMPLE_W-1:0] in_data,
    input logic [           LANES-1:0] in_valid,
    input logic [           LANES-1:0] in_tdd,
    input logic [           LANES-1:0] in_swap_lut,
    input logic [           LANES-1:0] in_swap_poly,
    input logic [           LANES-1:0] in_sat,

    // table writes
    input logic                 wr_valid,
    input logic                 wr_replica,
    input logic [CHANNEL_W-1:0] wr_channel,
    input logic                 wr_lut,      // gain table, else polynomial stage
    input logic                 wr_cross,
    input logic [          1:0] wr_tap,
    input logic [   NODE_W-1:0] wr_node,
    input logic [ 2*COEF_W-1:0] wr_data,     // {q, i}
    input logic                 pairing_wr,
    input logic [         31:0] pairing,

    // power limit and meters, the same for both channels
    input logic        plim_enable,
    input logic [ 3:0] plim_block_log2,
    input logic [31:0] plim_threshold,
    input logic [ 3:0] meter_log2,

    output logic [LANES*2*SAMPLE_W-1:0] tx_out_data,
    output logic [           LANES-1:0] tx_out_valid,
    output logic [           LANES-1:0] plim_trip,
    output logic [           LANES-1:0] lut_active,
    output logic [           LANES-1:0] poly_active,
    output logic [        LANES*32-1:0] meter_in,
    output logic [        LANES*32-1:0] meter_out,
    output logic [        LANES*32-1:0] sat_count
);

  // CONFIGURATION
  hdp_cfg_if #(.NUM_CHANNELS(LANES)) cfg ();
  hdp_bank_if #(.NUM_CHANNELS(LANES)) bank ();
  hdp_tbl_wr_if tbl_wr ();

  always_comb begin
    cfg.glob = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cfg.chan[lane] = '0;
      cfg.chan[lane].plim_enable = plim_enable;
      cfg.chan[lane].plim_block_log2 = plim_block_log2;
      cfg.chan[lane].plim_threshold = plim_threshold;
      cfg.chan[lane].meter_log2 = meter_log2;
    end
  end

  assign cfg.wide = {LANES{wide}};
  assign cfg.flush = {LANES{flush}};

  assign bank.arm = '0;
  assign bank.arm_at = '{default: AT_NOW};
  assign bank.arm_sample = '0;
  assign bank.arm_lut = '0;
  assign bank.arm_poly = '0;
  assign bank.disarm = '0;
  assign bank.armed = '0;
  assign bank.tag_issued = '0;
  assign bank.sample_index = '0;
  assign bank.clear = clear;

  assign tbl_wr.valid = wr_valid;
  assign tbl_wr.replica = wr_replica;
  assign tbl_wr.channel = wr_channel;
  assign tbl_wr.stage = wr_lut ? STAGE_LUT : STAGE_POLY;
  assign tbl_wr.cross_term = wr_cross;
  assign tbl_wr.tap = wr_tap;
  assign tbl_wr.node = wr_node;
  assign tbl_wr.data = wr_data;
  assign tbl_wr.pairing_wr = pairing_wr;
  assign tbl_wr.pairing = word_to_pairing(pairing);

  // LANES
  hdp_mpoly_link_if #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS (CROSS_TERMS)
  ) mpoly_link[LANES] ();
  hdp_prot_link_if prot_link[LANES] ();

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hdp_sample_if lane_in ();
    hdp_sample_if lut_out ();
    hdp_sample_if mpoly_out ();
    logic lut_sat;
    logic lut_or_in_sat;
    logic mpoly_sat;

    assign lane_in.data = in_data[lane*2*SAMPLE_W+:2*SAMPLE_W];
    assign lane_in.side = '{
            valid: in_valid[lane],
            tdd: in_tdd[lane],
            swap_lut: in_swap_lut[lane],
            swap_poly: in_swap_poly[lane]
        };

    hdp_lut #(
        .NUM_CHANNELS(LANES),
        .CHANNEL(lane),
        .LUT_NODES(LUT_NODES),
        .WIDE_MODE(WIDE_MODE)
    ) u_lut (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.unit),
        .tbl_wr(tbl_wr.dst),
        .bank(bank.lut),
        .in(lane_in.dst),
        .out(lut_out.src),
        .out_sat(lut_sat)
    );

    // An extra clip flag from the testbench lets the counter see two clips in one beat on demand.
    // It is delayed to ride with its sample out of the gain table.
    logic [LAT_LUT-1:0] extra_sat_q;

    always_ff @(posedge clk) begin
      if (!rst_n) extra_sat_q <= '0;
      else extra_sat_q <= {extra_sat_q[LAT_LUT-2:0], in_sat[lane]};
    end

    assign lut_or_in_sat = lut_sat | extra_sat_q[LAT_LUT-1];

    hdp_mpoly #(
        .NUM_CHANNELS(LANES),
        .CHANNEL(lane),
        .MEMORY_DEPTH(MEMORY_DEPTH),
        .CROSS_TERMS(CROSS_TERMS),
        .WIDE_MODE(WIDE_MODE)
    ) u_mpoly (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.unit),
        .tbl_wr(tbl_wr.dst),
        .bank(bank.poly),
        .in(lut_out.dst),
        .in_sat(lut_or_in_sat),
        .out(mpoly_out.src),
        .out_sat(mpoly_sat),
        .link_out(mpoly_link[lane].src),
        .link_in(mpoly_link[lane^1].dst)
    );

    hdp_prot #(
        .NUM_CHANNELS(LANES),
        .CHANNEL(lane),
        .WIDE_MODE(WIDE_MODE)
    ) u_prot (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.prot),
        .clear(clear[lane]),
        .in(mpoly_out.dst),
        .in_sat(mpoly_sat),
        .source(lane_in.dst),
        .link_out(prot_link[lane].src),
        .link_in(prot_link[lane^1].dst),
        .plim_trip(plim_trip[lane]),
        .tx_out_data(tx_out_data[lane*2*SAMPLE_W+:2*SAMPLE_W]),
        .tx_out_valid(tx_out_valid[lane])
    );

    assign meter_in[lane*32+:32]  = cfg.meter_in[lane];
    assign meter_out[lane*32+:32] = cfg.meter_out[lane];
    assign sat_count[lane*32+:32] = cfg.sat_count[lane];
  end

  assign lut_active  = bank.lut_active;
  assign poly_active = bank.poly_active;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] unused_swapped;  // the tests read the selects
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_swapped = bank.lut_swapped ^ bank.poly_swapped;

endmodule
