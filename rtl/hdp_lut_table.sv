// Interpolated complex gain table with one or two banks in even and odd node arrays.
module hdp_lut_table
  import hdp_pkg::*;
#(
    parameter int unsigned NODES = 32,
    parameter int unsigned BANKS = 2,
    parameter hdp_coef_t IDENTITY = COEF_ONE
) (
    input logic clk,

    // node write
    input logic                   wr_en,
    input logic                   wr_bank,
    input logic      [NODE_W-1:0] wr_node,
    input hdp_coef_t              wr_data,

    // interpolated read, gain valid three cycles later
    input  logic                   rd_bank,
    input  logic                   rd_identity,
    input  logic      [NODE_W-1:0] rd_index,
    input  logic      [  FRAC_W:0] rd_frac,
    output hdp_coef_t              gain
);

  localparam int unsigned NODE_BITS = $clog2(NODES);
  localparam int unsigned HALF_DEPTH = NODES / 2;
  localparam int unsigned ARRAY_DEPTH = BANKS * HALF_DEPTH;
  localparam int unsigned ARRAY_ADDR_W = $clog2(ARRAY_DEPTH);
  localparam int unsigned ENTRY_W = $bits(hdp_coef_t);
  localparam int unsigned DIFF_W = COEF_W + 1;
  localparam int unsigned MAC_W = COEF_W + FRAC_W + 2;

  if (BANKS < 1 || BANKS > 2 || NODES < 4 || NODES > 2 ** NODE_W || 2 ** NODE_BITS != NODES)
  begin : g_parameter_check
    $error("hdp_lut_table supports one or two banks of a power-of-two node count");
  end

  // ADDRESSES
  // Left node n and right node n+1 always have opposite parity, so the even array is read at
  // (n+1)/2 and the odd array at n/2 in the same cycle. The bank is the top address bit.
  logic [NODE_BITS-1:0] left_node;
  logic [NODE_BITS-1:0] write_node;
  logic [NODE_BITS-2:0] even_row;
  logic [NODE_BITS-2:0] odd_row;
  logic [ARRAY_ADDR_W-1:0] even_rd_addr;
  logic [ARRAY_ADDR_W-1:0] odd_rd_addr;
  logic [ARRAY_ADDR_W-1:0] wr_addr;

  assign left_node  = rd_index[NODE_BITS-1:0];
  assign write_node = wr_node[NODE_BITS-1:0];
  assign odd_row    = left_node[NODE_BITS-1:1];
  assign even_row   = odd_row + (NODE_BITS - 1)'(left_node[0]);

  if (BANKS == 2) begin : g_bank_bit
    assign even_rd_addr = {rd_bank, even_row};
    assign odd_rd_addr  = {rd_bank, odd_row};
    assign wr_addr      = {wr_bank, write_node[NODE_BITS-1:1]};
  end else begin : g_no_bank_bit
    assign even_rd_addr = even_row;
    assign odd_rd_addr  = odd_row;
    assign wr_addr      = write_node[NODE_BITS-1:1];

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_bank;  // one bank ignores the selects
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_bank = wr_bank ^ rd_bank;
  end

  if (NODE_BITS < NODE_W) begin : g_narrow
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_high;  // node numbers stay below NODES, callers decode the range
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_high = ^{wr_node[NODE_W-1:NODE_BITS], rd_index[NODE_W-1:NODE_BITS]};
  end

  // NODE ARRAYS
  logic [ENTRY_W-1:0] even_data;
  logic [ENTRY_W-1:0] odd_data;

  hdp_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ARRAY_DEPTH),
      .LEAST_AREA(1'b1)
  ) u_even (
      .clk(clk),
      .wr_en(wr_en && !write_node[0]),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(1'b1),
      .rd_addr(even_rd_addr),
      .rd_data(even_data)
  );

  hdp_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ARRAY_DEPTH),
      .LEAST_AREA(1'b1)
  ) u_odd (
      .clk(clk),
      .wr_en(wr_en && write_node[0]),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(1'b1),
      .rd_addr(odd_rd_addr),
      .rd_data(odd_data)
  );

  // READ STAGE
  logic odd_left_q;
  logic identity_q;
  logic [FRAC_W:0] frac_q;

  always_ff @(posedge clk) begin
    odd_left_q <= left_node[0];
    identity_q <= rd_identity;
    frac_q     <= rd_frac;
  end

  // NODE ORDER AND IDENTITY
  // The arrays are never reset, so the identity flag must override whatever they return.
  hdp_coef_t left;
  hdp_coef_t right;

  always_comb begin
    if (identity_q) begin
      left  = IDENTITY;
      right = IDENTITY;
    end else if (odd_left_q) begin
      left  = odd_data;
      right = even_data;
    end else begin
      left  = even_data;
      right = odd_data;
    end
  end

  // SLOPE
  logic signed [DIFF_W-1:0] diff_i_q;
  logic signed [DIFF_W-1:0] diff_q_q;
  logic signed [COEF_W-1:0] base_i_q;
  logic signed [COEF_W-1:0] base_q_q;
  logic [FRAC_W:0] weight_q;

  always_ff @(posedge clk) begin
    diff_i_q <= DIFF_W'(right.i) - DIFF_W'(left.i);
    diff_q_q <= DIFF_W'(right.q) - DIFF_W'(left.q);
    base_i_q <= left.i;
    base_q_q <= left.q;
    weight_q <= frac_q;
  end

  // INTERPOLATE
  function automatic logic signed [COEF_W-1:0] interpolate(input logic signed [COEF_W-1:0] base,
                                                           input logic signed [DIFF_W-1:0] diff,
                                                           input logic [FRAC_W:0] weight);
    logic signed [MAC_W-1:0] sum;
    logic signed [FRAC_W+1:0] weight_signed;
    // A named signed weight, because Verilator 5.052 multiplies the inline $signed({1'b0, weight})
    // wrongly at weight 4096 with a negative slope.
    weight_signed = {1'b0, weight};
    sum = (MAC_W'(base) <<< FRAC_W) + diff * weight_signed + MAC_W'(1 << (FRAC_W - 1));
    return COEF_W'(sum >>> FRAC_W);
  endfunction

  always_ff @(posedge clk) begin
    gain.i <= interpolate(base_i_q, diff_i_q, weight_q);
    gain.q <= interpolate(base_q_q, diff_q_q, weight_q);
  end

endmodule
