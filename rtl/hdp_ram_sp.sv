// Single-port RAM with a registered read, held in flops or tiled from ASAP7 SRAM macros.
module hdp_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,     // read or write this cycle
    input  logic                     we,     // write when en and we
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata   // data of the read in the previous cycle
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // MACRO SELECTION
  localparam int unsigned MACRO_DEPTH = DEPTH > 256 ? 2048 : (DEPTH > 128 || WIDTH <= 32) ? 256 : 128;
  localparam int unsigned MACRO_WIDTH = DEPTH > 256 ? 39 : WIDTH <= 32 ? 32 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 1 << ROW_W;
  localparam int unsigned TILED_W = COLUMNS * MACRO_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $error("hdp_ram_sp needs DEPTH of 2 or more");
  end

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    logic [ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [TILED_W-1:0] macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */  // pad bits of the last column are never read
    logic [TILED_W-1:0] row_rdata[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    assign macro_wdata = TILED_W'(wdata);

    // OUTPUT SELECT
    if (ROWS > 1) begin : g_row_select
      logic [  ROW_W-1:0] read_row_q;
      logic [TILED_W-1:0] slot_rdata [ROW_SLOTS];

      // The row of the last read selects the output, so the output holds between reads.
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q <= row;
        end
      end

      for (genvar s = 0; s < ROW_SLOTS; s++) begin : g_slot
        if (s < ROWS) begin : g_used
          assign slot_rdata[s] = row_rdata[s];
        end else begin : g_unused
          assign slot_rdata[s] = '0;
        end
      end

      assign rdata = slot_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_single_row
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    // MACRO TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(macro_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

endmodule
