// Assertions on the bank bit of every table array access.
module hdp_lut_table_chk #(
    parameter int unsigned BANKS  = 2,
    parameter int unsigned ADDR_W = 5
) (
    input logic              clk,
    input logic              rd_bank,
    input logic              wr_en,
    input logic              wr_bank,
    input logic [ADDR_W-1:0] even_rd_addr,
    input logic [ADDR_W-1:0] odd_rd_addr,
    input logic [ADDR_W-1:0] wr_addr
);

  if (BANKS == 2) begin : g_two_banks
    read_in_sample_bank :
    assert property (@(posedge clk) even_rd_addr[ADDR_W-1] == rd_bank &&
        odd_rd_addr[ADDR_W-1] == rd_bank)
    else $error("table array read outside the bank of the sample");

    write_in_write_bank :
    assert property (@(posedge clk) wr_en |-> wr_addr[ADDR_W-1] == wr_bank)
    else $error("table array write outside the bank it was meant for");
  end else begin : g_one_bank
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;  // one bank has no bank bit
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused = ^{clk, rd_bank, wr_en, wr_bank, even_rd_addr, odd_rd_addr, wr_addr};
  end

endmodule

bind hdp_lut_table hdp_lut_table_chk #(
    .BANKS (BANKS),
    .ADDR_W(ARRAY_ADDR_W)
) u_lut_table_chk (
    .clk(clk),
    .rd_bank(rd_bank),
    .wr_en(wr_en),
    .wr_bank(wr_bank),
    .even_rd_addr(even_rd_addr),
    .odd_rd_addr(odd_rd_addr),
    .wr_addr(wr_addr)
);
