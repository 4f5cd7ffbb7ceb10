// Interpolated complex gain table with one or two banks held in flops.
module hdp_lut_table
  import hdp_pkg::*;
#(
    parameter int unsigned NODES = 32,
    parameter int unsigned BANKS = 2,
    parameter int unsigned READ_STAGES = 1,  // 2 puts a register between read and subtract
    parameter hdp_coef_t IDENTITY = COEF_ONE
) (
    input logic clk,

    // node write
    input logic                   wr_en,
    input logic                   wr_bank,
    input logic      [NODE_W-1:0] wr_node,
    input hdp_coef_t              wr_data,

    // interpolated read, gain valid READ_STAGES + 1 cycles later
    input  logic                   rd_bank,
    input  logic                   rd_identity,
    input  logic      [NODE_W-1:0] rd_index,
    input  logic      [  FRAC_W:0] rd_frac,
    output hdp_coef_t              gain
);

  localparam int unsigned ADDR_W = $clog2(NODES);
  localparam int unsigned DIFF_W = COEF_W + 1;
  localparam int unsigned MAC_W = COEF_W + FRAC_W + 2;

  if (BANKS < 1 || BANKS > 2 || READ_STAGES < 1 || READ_STAGES > 2) begin : g_parameter_check
    $error("hdp_lut_table supports one or two banks and one or two read stages");
  end

  // STORAGE
  // One array per bank keeps each under the flop-memory limit of synthesis.
  logic write_bank;
  hdp_coef_t bank_left[BANKS];
  hdp_coef_t bank_right[BANKS];
  logic [ADDR_W-1:0] index;
  logic [ADDR_W-1:0] next_index;

  if (BANKS == 2) begin : g_two_banks
    assign write_bank = wr_bank;
  end else begin : g_one_bank
    assign write_bank = 1'b0;
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_bank;  // one bank ignores the selects
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_bank = wr_bank ^ rd_bank;
  end

  assign index = rd_index[ADDR_W-1:0];
  assign next_index = index + 1'b1;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    hdp_coef_t storage[NODES];

    always_ff @(posedge clk) begin
      if (wr_en && 32'(write_bank) == bank) storage[wr_node[ADDR_W-1:0]] <= wr_data;
    end

    assign bank_left[bank]  = storage[index];
    assign bank_right[bank] = storage[next_index];
  end

  // READ BOTH NODES
  hdp_coef_t stored_left;
  hdp_coef_t stored_right;
  hdp_coef_t left;
  hdp_coef_t right;

  if (BANKS == 2) begin : g_pick_bank
    assign stored_left  = bank_left[rd_bank];
    assign stored_right = bank_right[rd_bank];
  end else begin : g_only_bank
    assign stored_left  = bank_left[0];
    assign stored_right = bank_right[0];
  end

  always_comb begin
    if (rd_identity) begin
      left  = IDENTITY;
      right = IDENTITY;
    end else begin
      left  = stored_left;
      right = stored_right;
    end
  end

  hdp_coef_t left_q;
  hdp_coef_t right_q;
  logic [FRAC_W:0] frac_q;

  if (READ_STAGES == 2) begin : g_read_register
    always_ff @(posedge clk) begin
      left_q  <= left;
      right_q <= right;
      frac_q  <= rd_frac;
    end
  end else begin : g_read_direct
    assign left_q  = left;
    assign right_q = right;
    assign frac_q  = rd_frac;
  end

  if (ADDR_W < NODE_W) begin : g_narrow
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_high;  // node numbers stay below NODES, callers decode the range
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_high = ^{wr_node[NODE_W-1:ADDR_W], rd_index[NODE_W-1:ADDR_W]};
  end

  // SLOPE
  logic signed [DIFF_W-1:0] diff_i_q;
  logic signed [DIFF_W-1:0] diff_q_q;
  logic signed [COEF_W-1:0] base_i_q;
  logic signed [COEF_W-1:0] base_q_q;
  logic [FRAC_W:0] weight_q;

  always_ff @(posedge clk) begin
    diff_i_q <= DIFF_W'(right_q.i) - DIFF_W'(left_q.i);
    diff_q_q <= DIFF_W'(right_q.q) - DIFF_W'(left_q.q);
    base_i_q <= left_q.i;
    base_q_q <= left_q.q;
    weight_q <= frac_q;
  end

  // INTERPOLATE
  function automatic logic signed [COEF_W-1:0] interpolate(input logic signed [COEF_W-1:0] base,
                                                           input logic signed [DIFF_W-1:0] diff,
                                                           input logic [FRAC_W:0] weight);
    logic signed [MAC_W-1:0] sum;
    sum = (MAC_W'(base) <<< FRAC_W) + diff * $signed({1'b0, weight}) + MAC_W'(1 << (FRAC_W - 1));
    return COEF_W'(sum >>> FRAC_W);
  endfunction

  always_ff @(posedge clk) begin
    gain.i <= interpolate(base_i_q, diff_i_q, weight_q);
    gain.q <= interpolate(base_q_q, diff_q_q, weight_q);
  end

endmodule
