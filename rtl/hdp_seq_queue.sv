// Shared command queue with a dispatcher that takes the oldest command whose slot is free.
module hdp_seq_queue
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    localparam int unsigned COUNT_W = $clog2(CMD_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic     push,
    input hdp_cmd_t push_cmd,

    input  logic     [NUM_CHANNELS-1:0] slot_free,
    input  logic                        reject_free,  // slot for channel fields out of range
    output logic                        dispatch,
    output hdp_cmd_t                    dispatch_cmd,

    output logic [     COUNT_W-1:0] count,
    output logic                    full,
    output logic [NUM_CHANNELS-1:0] buffer_queued,  // a buffer command of the channel waits
    output logic [NUM_CHANNELS-1:0] solve_queued,
    output logic [NUM_CHANNELS-1:0] queued          // any command of the channel waits
);

  localparam int unsigned DEPTH = CMD_QUEUE_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned FIELDS = 1 << CMD_CHANNEL_W;

  hdp_cmd_t entry_q[DEPTH];
  logic [COUNT_W-1:0] count_q;

  logic [FIELDS-1:0] free_by_field;
  logic [DEPTH-1:0] eligible;
  logic [INDEX_W-1:0] pick;
  logic [COUNT_W-1:0] push_slot;

  // SLOT AVAILABILITY PER CHANNEL FIELD
  for (genvar f = 0; f < FIELDS; f++) begin : g_field
    if (f < NUM_CHANNELS) begin : g_channel
      assign free_by_field[f] = slot_free[f];
    end else begin : g_reject
      assign free_by_field[f] = reject_free;
    end
  end

  // OLDEST ELIGIBLE ENTRY
  for (genvar k = 0; k < DEPTH; k++) begin : g_eligible
    assign eligible[k] = (COUNT_W'(k) < count_q) && free_by_field[entry_q[k].channel];
  end

  always_comb begin
    pick = '0;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      if (eligible[k]) pick = INDEX_W'(k);
    end
  end

  assign dispatch = |eligible;
  assign dispatch_cmd = entry_q[pick];

  // SHIFT AND APPEND
  // Entries stay packed from index 0 (oldest), so a dispatch closes the gap it leaves.
  assign push_slot = count_q - COUNT_W'(dispatch);

  always_ff @(posedge clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (dispatch && INDEX_W'(k) >= pick && k < DEPTH - 1) entry_q[k] <= entry_q[k+1];
      if (push && !full && push_slot == COUNT_W'(k)) entry_q[k] <= push_cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push && !full) - COUNT_W'(dispatch);
    end
  end

  assign count = count_q;
  assign full  = (count_q == COUNT_W'(DEPTH));

  // BUFFER COMMANDS PER CHANNEL
  logic [DEPTH-1:0] buffer_entry;

  for (genvar k = 0; k < DEPTH; k++) begin : g_buffer_entry
    assign buffer_entry[k] = (COUNT_W'(k) < count_q) &&
        (entry_q[k].opcode inside {OP_CAPTURE, OP_ALIGN, OP_SOLVE, OP_LMS, OP_VERIFY});
  end

  always_comb begin
    buffer_queued = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (buffer_entry[k] && entry_q[k].channel == CMD_CHANNEL_W'(c)) buffer_queued[c] = 1'b1;
      end
    end
  end

  // ANY COMMAND PER CHANNEL
  always_comb begin
    queued = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (COUNT_W'(k) < count_q && entry_q[k].channel == CMD_CHANNEL_W'(c)) queued[c] = 1'b1;
      end
    end
  end

  // SOLVE COMMANDS PER CHANNEL
  logic [DEPTH-1:0] solve_entry;

  for (genvar k = 0; k < DEPTH; k++) begin : g_solve_entry
    assign solve_entry[k] = (COUNT_W'(k) < count_q) && (entry_q[k].opcode == OP_SOLVE);
  end

  always_comb begin
    solve_queued = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (solve_entry[k] && entry_q[k].channel == CMD_CHANNEL_W'(c)) solve_queued[c] = 1'b1;
      end
    end
  end

endmodule
