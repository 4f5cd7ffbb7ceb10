// Single-bank memory-polynomial actuator that the alignment stream runs the capture through.
module hdp_replica
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS  = 0
) (
    input logic clk,
    input logic rst_n,
    hdp_tbl_wr_if.dst tbl_wr,
    input logic set_identity,  // pulse: tables read as identity and the pairing is cleared
    input logic in_valid,
    input hdp_iq_t in_data,
    output logic out_valid,
    output hdp_iq_t out_data  // latency lat_mpoly(CROSS_TERMS), bit-exact with hdp_mpoly
);

  logic write;
  logic write_pairing;
  logic tap_in_range;
  hdp_side_t in_side;
  hdp_side_t out_side;
  logic core_sat;
  logic core_active;
  logic core_swapped;

  if (CROSS_TERMS > 0) begin : g_cross_decode
    assign tap_in_range = tbl_wr.cross_term ? 32'(tbl_wr.tap) < CROSS_TERMS :
        32'(tbl_wr.tap) < MEMORY_DEPTH;
  end else begin : g_memory_decode
    assign tap_in_range = 32'(tbl_wr.tap) < MEMORY_DEPTH;
  end

  assign write = tbl_wr.valid && tbl_wr.replica && tbl_wr.stage == STAGE_POLY && tap_in_range;
  assign write_pairing = tbl_wr.pairing_wr && tbl_wr.replica && (CROSS_TERMS > 0);

  assign in_side = '{valid: in_valid, tdd: 1'b0, swap_lut: 1'b0, swap_poly: 1'b0};

  // The replica runs a capture one sample per clock in both modes, so it has no partner lane.
  localparam int unsigned ENVELOPE_LINE = MEMORY_DEPTH +
      (CROSS_TERMS > 0 ? XTERM_LEAD + XTERM_LAG_MAX : 0);

  /* verilator lint_off UNUSEDSIGNAL */
  hdp_iq_t unused_line_data[MEMORY_DEPTH+3];
  logic [NODE_W-1:0] unused_line_index[ENVELOPE_LINE];
  logic [FRAC_W:0] unused_line_frac[ENVELOPE_LINE];
  logic unused_head_tag;
  logic [1:0] unused_identity;
  hdp_pairing_t unused_pairing[2];
  /* verilator lint_on UNUSEDSIGNAL */

  hdp_mpoly_core #(
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS(CROSS_TERMS),
      .BANKS(1)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .wide(1'b0),
      .wr_en(write),
      .wr_cross(tbl_wr.cross_term && CROSS_TERMS > 0),
      .wr_tap(tbl_wr.tap),
      .wr_node(tbl_wr.node),
      .wr_data(tbl_wr.data),
      .pairing_wr(write_pairing),
      .pairing(tbl_wr.pairing),
      .set_identity(set_identity),
      .in_data(in_data),
      .in_side(in_side),
      .out_data(out_data),
      .out_side(out_side),
      .out_sat(core_sat),
      .active(core_active),
      .swapped(core_swapped),
      .partner_data('{default: '0}),
      .partner_index('{default: '0}),
      .partner_frac('{default: '0}),
      .partner_select(1'b0),
      .partner_tag(1'b0),
      .partner_identity(2'b11),
      .partner_pairing('{default: PAIRING_NONE}),
      .line_data(unused_line_data),
      .line_index(unused_line_index),
      .line_frac(unused_line_frac),
      .head_tag(unused_head_tag),
      .identity(unused_identity),
      .pairing_state(unused_pairing)
  );

  assign out_valid = out_side.valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_side;  // only the valid bit rides through, and one bank never swaps
  logic [CHANNEL_W-1:0] unused_channel;  // replica writes take any channel field
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_side = ^{out_side.tdd, out_side.swap_lut, out_side.swap_poly, core_sat, core_active,
                         core_swapped};
  assign unused_channel = tbl_wr.channel;

endmodule
