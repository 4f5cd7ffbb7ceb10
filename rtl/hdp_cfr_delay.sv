// Delay matching of the main path of both CFR stages, as one circular register file.
module hdp_cfr_delay
  import hdp_pkg::*;
#(
    parameter int unsigned DELAY = 35,
    parameter int unsigned WIDE_DELAY = 0  // 0 when wide mode is not built
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wide,
    input  hdp_iq_t [CFR_STAGES-1:0] in_data,
    output hdp_iq_t [CFR_STAGES-1:0] out_data  // in_data of DELAY cycles before
);

  localparam int unsigned ADDR_W = 6;
  localparam int unsigned WORD_W = 64;
  localparam logic [ADDR_W-1:0] READ_BEHIND = ADDR_W'(DELAY - 1);
  localparam logic [ADDR_W-1:0] WIDE_READ_BEHIND = ADDR_W'((WIDE_DELAY > 0) ? WIDE_DELAY - 1 : DELAY - 1);

  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;

  if (DELAY < 2 || DELAY > (1 << ADDR_W)) begin : g_delay_check
    $error("hdp_cfr_delay: DELAY %0d out of range", DELAY);
  end

  if (CFR_STAGES * $bits(hdp_iq_t) != WORD_W) begin : g_width_check
    $error("hdp_cfr_delay: the stages do not fill one word");
  end

  // WRITE POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) write_addr <= '0;
    else write_addr <= write_addr + 1'b1;
  end

  // RING
  // The read is registered, so the address trails the write pointer by DELAY - 1.
  assign read_addr = write_addr - ((WIDE_DELAY > 0 && wide) ? WIDE_READ_BEHIND : READ_BEHIND);

  hdp_cfr_regfile u_ring (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(write_addr),
      .wr_data(in_data),
      .wr_mask({WORD_W{1'b1}}),
      .rd_addr(read_addr),
      .rd_data(out_data)
  );

endmodule
