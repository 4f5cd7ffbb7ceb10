// Register file with one write and one registered read port, in flops or ASAP7 register-file macros.
module hdp_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit LEAST_AREA = 1'b0  // pick flops or the macro of least placed area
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

  // STORAGE CHOICE
  typedef enum logic [1:0] {
    STORE_FLOPS,
    STORE_RF_32X46,
    STORE_RF_64X64,
    STORE_RF_128X64
  } store_e;

  // Areas are in units of 1e-4 um2 and macro sizes in units of 0.01 um. A macro is counted with the
  // placement halo on every side, because no cell may sit there.
  localparam longint unsigned FLOP_BIT_AREA = 4500;  // flop with its write and read multiplexers
  localparam longint unsigned HALO = 200;

  function automatic longint unsigned placed_area(store_e kind);
    longint unsigned macro_depth;
    longint unsigned macro_width;
    longint unsigned size_x;
    longint unsigned size_y;
    case (kind)
      STORE_RF_32X46: begin
        macro_depth = 32;
        macro_width = 46;
        size_x = 608;
        size_y = 1680;
      end
      STORE_RF_64X64: begin
        macro_depth = 64;
        macro_width = 64;
        size_x = 836;
        size_y = 2800;
      end
      STORE_RF_128X64: begin
        macro_depth = 128;
        macro_width = 64;
        size_x = 836;
        size_y = 3360;
      end
      default: return longint'(WIDTH) * longint'(DEPTH) * FLOP_BIT_AREA;
    endcase
    return ((longint'(DEPTH) + macro_depth - 1) / macro_depth) *
        ((longint'(WIDTH) + macro_width - 1) / macro_width) * (size_x + 2 * HALO) * (size_y + 2 * HALO);
  endfunction

  function automatic store_e choose_store();
    store_e best;
    if (!LEAST_AREA) begin
      if (WIDTH * DEPTH <= FLOP_BITS_MAX) return STORE_FLOPS;
      return DEPTH > 64 ? STORE_RF_128X64 : STORE_RF_64X64;
    end
    best = STORE_FLOPS;
    if (placed_area(STORE_RF_32X46) < placed_area(best)) best = STORE_RF_32X46;
    if (placed_area(STORE_RF_64X64) < placed_area(best)) best = STORE_RF_64X64;
    if (placed_area(STORE_RF_128X64) < placed_area(best)) best = STORE_RF_128X64;
    return best;
  endfunction

  localparam store_e STORE = choose_store();

  // MACRO GEOMETRY
  localparam int unsigned MACRO_DEPTH = STORE == STORE_RF_32X46 ? 32 : STORE == STORE_RF_128X64 ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = STORE == STORE_RF_32X46 ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 1 << ROW_W;
  localparam int unsigned TILED_W = COLUMNS * MACRO_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $error("hdp_ram_1r1w needs DEPTH of 2 or more");
  end

  if (STORE == STORE_FLOPS) begin : g_flops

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
        if (STORE == STORE_RF_128X64) begin : g_128x64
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
        end else if (STORE == STORE_RF_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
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
