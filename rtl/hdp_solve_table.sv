// Table writes of the solver: node values from the working store to 18-bit gains.
module hdp_solve_table
  import hdp_pkg::*;
#(
    parameter int unsigned CROSS_TERMS = 2
) (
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
    input logic                        xterm,         // the taps are cross terms
    input logic                        last,          // last read of the TABLE instruction
    input logic  [CROSS_TERMS_MAX-1:0] term_enabled,
    input hdp_pairing_t                pairing,       // written after the last cross table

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
  logic zero_q;
  logic zero_out;
  logic last_q;
  logic last_out;
  logic pairing_wr_q;
  hdp_pairing_t pairing_built;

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
      last_q <= 1'b0;
      last_out <= 1'b0;
      pairing_wr_q <= 1'b0;
    end else begin
      table_read_q <= read && !cancel;
      table_out_valid <= table_read_q && !cancel;
      last_q <= read && last && xterm && !cancel;
      last_out <= last_q && !cancel;
      pairing_wr_q <= last_out && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    table_node_q <= lut ? lut_node : node;
    table_tap_q <= lut ? 2'd0 : tap;
    table_node_out <= table_node_q;
    table_tap_out <= table_tap_q;
    zero_q <= xterm && !term_enabled[tap];
    zero_out <= zero_q;
  end

  // Terms at or above CROSS_TERMS are not built, so they stay disabled whatever the job held.
  always_comb begin
    pairing_built = PAIRING_NONE;
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      if (term < int'(CROSS_TERMS)) pairing_built[term] = pairing[term];
    end
  end

  assign tbl_wr.valid = table_out_valid;
  assign tbl_wr.replica = replica;
  assign tbl_wr.channel = channel;
  assign tbl_wr.stage = stage_lut ? STAGE_LUT : STAGE_POLY;
  assign tbl_wr.tap = table_tap_out;
  assign tbl_wr.node = table_node_out;
  assign tbl_wr.data = zero_out ? '0 : '{q: fixed_im, i: fixed_re};
  assign tbl_wr.cross_term = xterm;
  assign tbl_wr.pairing_wr = pairing_wr_q;
  assign tbl_wr.pairing = pairing_built;

endmodule
