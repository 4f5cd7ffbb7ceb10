// Register file with one write and one registered read port, in flops or ASAP7 register-file macros.
module hdp_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [WIDTH-1:0]         rd_data  // a read of the address written in the same cycle returns the old data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // MACRO SELECTION
  localparam int unsigned MACRO_DEPTH = DEPTH > 64 ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 1 << ROW_W;
  localparam int unsigned TILED_W = COLUMNS * MACRO_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $error("hdp_ram_1r1w needs DEPTH of 2 or more");
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macros

    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [TILED_W-1:0] macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
    logic [TILED_W-1:0] row_rdata[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
    end

    assign macro_wdata = TILED_W'(wr_data);

    // OUTPUT SELECT
    if (ROWS > 1) begin : g_row_select
      logic [  ROW_W-1:0] read_row_q;
      logic [TILED_W-1:0] slot_rdata [ROW_SLOTS];

      // The row of the last read selects the output, so the output holds between reads.
      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row_q <= rd_row;
        end
      end

      for (genvar s = 0; s < ROW_SLOTS; s++) begin : g_slot
        if (s < ROWS) begin : g_used
          assign slot_rdata[s] = row_rdata[s];
        end else begin : g_unused
          assign slot_rdata[s] = '0;
        end
      end

      assign rd_data = slot_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_single_row
      assign rd_data = row_rdata[0][WIDTH-1:0];
    end

    // MACRO TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = wr_en && (wr_row == ROW_W'(r));
      assign row_read  = rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(row_read),
              .raddr_in(macro_rd_addr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_write),
              .waddr_in(macro_wr_addr),
              .wdata_in(macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(row_read),
              .raddr_in(macro_rd_addr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_write),
              .waddr_in(macro_wr_addr),
              .wdata_in(macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

  end

endmodule
