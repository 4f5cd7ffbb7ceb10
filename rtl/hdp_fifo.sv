// First-word-fall-through FIFO on the register-file wrapper.
module hdp_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,   // ignored when full
    input  logic [  WIDTH-1:0] wdata,
    input  logic               pop,    // ignored when empty
    output logic [  WIDTH-1:0] rdata,  // head, valid while not empty
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  if (DEPTH != (1 << ADDR_W) || DEPTH < 2) begin : g_depth_check
    $error("hdp_fifo needs a power-of-two DEPTH of 2 or more");
  end

  logic [ADDR_W-1:0] wr_ptr_q;
  logic [ADDR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;  // entries in the memory, not yet moved to the head
  logic head_valid_q;
  logic head_from_ram_q;
  logic [WIDTH-1:0] bypass_q;
  logic [WIDTH-1:0] ram_rdata;

  logic do_push;
  logic do_pop;
  logic head_free;
  logic ram_read;
  logic ram_write;
  logic bypass_write;

  // CONTROL
  assign do_push = push && !full;
  assign do_pop = pop && head_valid_q;
  assign head_free = !head_valid_q || do_pop;

  // The head refills from the memory first, so a push bypasses the memory only when it is empty.
  assign ram_read = head_free && (stored_q != '0);
  assign bypass_write = do_push && head_free && (stored_q == '0);
  assign ram_write = do_push && !bypass_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      stored_q        <= '0;
      head_valid_q    <= 1'b0;
      head_from_ram_q <= 1'b0;
    end else begin
      if (ram_write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= rd_ptr_q + 1'b1;
      stored_q <= stored_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);

      if (head_free) begin
        head_valid_q    <= ram_read || bypass_write;
        head_from_ram_q <= ram_read;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bypass_write) bypass_q <= wdata;
  end

  // STORAGE
  hdp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(wdata),
      .rd_en(ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rdata)
  );

  // STATUS
  assign rdata = head_from_ram_q ? ram_rdata : bypass_q;
  assign empty = !head_valid_q;
  assign count = stored_q + COUNT_W'(head_valid_q);
  assign full  = (count == COUNT_W'(DEPTH));

endmodule
