// Table writes of the solver: node values from the working store to 18-bit gains.
module hdp_solve_table
  import hdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        read,       // the TABLE instruction reads the working store
    input logic                        cancel,
    input logic                        lut,
    input logic        [   NODE_W-1:0] lut_node,
    input logic        [          5:0] node,
    input logic        [          1:0] tap,
    input hdp_cfloat_t                 value,      // the read data of that cycle
    input logic                        replica,
    input logic                        stage_lut,
    input logic        [CHANNEL_W-1:0] channel,

    hdp_tbl_wr_if.src tbl_wr
);

  logic table_read_q;
  logic table_out_valid;
  logic [5:0] table_node_q;
  logic [5:0] table_node_out;
  logic [1:0] table_tap_q;
  logic [1:0] table_tap_out;
  logic signed [COEF_W-1:0] fixed_re;
  logic signed [COEF_W-1:0] fixed_im;

  hdp_solve_tofix u_tofix_re (
      .clk  (clk),
      .value(value.re),
      .fixed(fixed_re)
  );

  hdp_solve_tofix u_tofix_im (
      .clk  (clk),
      .value(value.im),
      .fixed(fixed_im)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_read_q <= 1'b0;
      table_out_valid <= 1'b0;
    end else begin
      table_read_q <= read && !cancel;
      table_out_valid <= table_read_q && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    table_node_q <= lut ? lut_node : node;
    table_tap_q <= lut ? 2'd0 : tap;
    table_node_out <= table_node_q;
    table_tap_out <= table_tap_q;
  end

  assign tbl_wr.valid = table_out_valid;
  assign tbl_wr.replica = replica;
  assign tbl_wr.channel = channel;
  assign tbl_wr.stage = stage_lut ? STAGE_LUT : STAGE_POLY;
  assign tbl_wr.tap = table_tap_out;
  assign tbl_wr.node = table_node_out;
  assign tbl_wr.data = '{q: fixed_im, i: fixed_re};
  assign tbl_wr.cross_term = 1'b0;
  assign tbl_wr.pairing_wr = 1'b0;
  assign tbl_wr.pairing = PAIRING_NONE;

endmodule
