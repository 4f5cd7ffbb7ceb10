// The polynomial actuator and the replica at memory depths 1 to 3, side by side on one write port.
module mpoly_depths_top
  import hdp_pkg::*;
#(
    parameter int unsigned DEPTHS = 3  // a two-bit tap is always below 4, so depth 4 is left out
) (
    input logic clk,
    input logic rst_n,

           hdp_tbl_wr_if.dst              tbl_wr,
    input  logic                          replica_identity,
    input  logic      [DEPTHS-1:0]        clear,
           hdp_sample_if.dst              in,
    input  logic                          in_sat,
    output hdp_iq_t   [DEPTHS-1:0]        out_data,
    output hdp_side_t [DEPTHS-1:0]        out_side,
    output logic      [DEPTHS-1:0]        out_sat,
    output logic      [DEPTHS-1:0]        active,
    output logic      [DEPTHS-1:0]        swapped,
    output logic      [DEPTHS-1:0]        replica_valid,
    output hdp_iq_t   [DEPTHS-1:0]        replica_data
);

  // Each actuator has a bank interface of its own, because several drivers of one vector of an
  // interface are read as conflicts.
  for (genvar depth = 1; depth <= DEPTHS; depth++) begin : g_depth
    hdp_sample_if stage_out ();
    hdp_bank_if #(.NUM_CHANNELS(1)) bank ();
    hdp_cfg_if #(.NUM_CHANNELS(1)) cfg ();
    hdp_mpoly_link_if #(.MEMORY_DEPTH(depth)) link ();

    assign bank.clear = clear[depth-1];
    assign cfg.wide = '0;
    assign cfg.flush = '0;

    hdp_mpoly #(
        .NUM_CHANNELS(1),
        .CHANNEL(0),
        .MEMORY_DEPTH(depth)
    ) u_mpoly (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.unit),
        .tbl_wr(tbl_wr),
        .bank(bank.poly),
        .in(in),
        .in_sat(in_sat),
        .out(stage_out.src),
        .out_sat(out_sat[depth-1]),
        .link_out(link.src),
        .link_in(link.dst)
    );

    assign out_data[depth-1] = stage_out.data;
    assign out_side[depth-1] = stage_out.side;
    assign active[depth-1]   = bank.poly_active[0];
    assign swapped[depth-1]  = bank.poly_swapped[0];

    hdp_replica #(
        .MEMORY_DEPTH(depth)
    ) u_replica (
        .clk(clk),
        .rst_n(rst_n),
        .tbl_wr(tbl_wr),
        .set_identity(replica_identity),
        .in_valid(in.side.valid),
        .in_data(in.data),
        .out_valid(replica_valid[depth-1]),
        .out_data(replica_data[depth-1])
    );
  end

endmodule
