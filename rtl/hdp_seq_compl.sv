// Completion FIFO, written with the finished slots in the order they finished.
module hdp_seq_compl
  import hdp_pkg::*;
#(
    parameter int unsigned SLOTS = 5,  // channel slots and the slot for refused channel fields
    localparam int unsigned COUNT_W = $clog2(COMPL_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic       [SLOTS-1:0] record_valid,  // held until taken
    input  hdp_compl_t [SLOTS-1:0] record,
    output logic       [SLOTS-1:0] taken,

    input  logic                     pop,
    output logic                     head_valid,
    output hdp_compl_t               head,
    output logic       [COUNT_W-1:0] count,
    output logic                     written      // a record entered the FIFO
);

  localparam int unsigned INDEX_W = $clog2(SLOTS);

  // AGE ORDER
  // older[i][j] is set when slot i finished before slot j. Slots that finish in the same cycle
  // are ordered by index, so the lower channel goes first.
  logic [SLOTS-1:0] waiting_q;
  logic [SLOTS-1:0][SLOTS-1:0] older_q;
  logic [SLOTS-1:0][SLOTS-1:0] older;
  logic [SLOTS-1:0] arriving;
  logic [SLOTS-1:0] first;

  assign arriving = record_valid & ~waiting_q;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (i == j) older[i][j] = 1'b0;
        else if (arriving[i] && arriving[j]) older[i][j] = (i < j);
        else if (arriving[j]) older[i][j] = 1'b1;
        else if (arriving[i]) older[i][j] = 1'b0;
        else older[i][j] = older_q[i][j];
      end
    end
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_first
    logic [SLOTS-1:0] blocked_by;
    for (genvar j = 0; j < SLOTS; j++) begin : g_other
      assign blocked_by[j] = record_valid[j] && older[j][i];
    end
    assign first[i] = record_valid[i] && !(|blocked_by);
  end

  // WRITE SELECT
  logic fifo_full;
  logic write;
  logic [INDEX_W-1:0] winner;
  hdp_compl_t write_record;

  always_comb begin
    winner = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (first[i]) winner = INDEX_W'(i);
    end
  end

  assign write = (|first) && !fifo_full;
  // SLOTS is not a power of two, so the record is picked by a one-hot select, not an index.
  always_comb begin
    write_record = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (winner == INDEX_W'(i)) write_record = record[i];
    end
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_taken
    assign taken[i] = write && (winner == INDEX_W'(i));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      older_q   <= '0;
    end else begin
      waiting_q <= record_valid & ~taken;
      older_q   <= older;
    end
  end

  // FIFO
  logic empty;

  hdp_fifo #(
      .WIDTH($bits(hdp_compl_t)),
      .DEPTH(COMPL_FIFO_DEPTH)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (write),
      .wdata(write_record),
      .pop  (pop),
      .rdata(head),
      .empty(empty),
      .full (fifo_full),
      .count(count)
  );

  assign head_valid = !empty;
  assign written = write;

endmodule
