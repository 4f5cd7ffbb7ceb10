// One 64 x 64 register-file macro of the CFR, with a write mask and a registered read.
module hdp_cfr_regfile #(
    parameter int unsigned ADDR_W = 6,
    parameter int unsigned WIDTH  = 64
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask,  // bits written where set
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data   // one cycle after rd_addr, old data on a same-cycle write
);

  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned MACRO_WIDTH = 64;

  if (ADDR_W != MACRO_ADDR_W || WIDTH != MACRO_WIDTH) begin : g_size_check
    $error("hdp_cfr_regfile: only the 64 x 64 macro is wrapped");
  end

  fakeregfile_64x64 u_macro (
      .rclk     (clk),
      .ren_in   (1'b1),
      .raddr_in (rd_addr),
      .rdata_out(rd_data),
      .wclk     (clk),
      .wen_in   (wr_en),
      .waddr_in (wr_addr),
      .wdata_in (wr_data),
      .wmask_in (wr_mask)
  );

endmodule
