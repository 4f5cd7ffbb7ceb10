// Command queue alone, with free slot availability.
module seq_queue_wrap
  import hdp_pkg::*;
#(
    localparam int unsigned CHANNELS = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            push,
    input logic        [        TAG_W-1:0] push_tag,
    input hdp_opcode_e                     push_opcode,
    input logic        [CMD_CHANNEL_W-1:0] push_channel,
    input logic        [     CHANNELS-1:0] slot_free,
    input logic                            reject_free
);

  logic dispatch;
  hdp_cmd_t dispatch_cmd;
  logic [4:0] count;
  logic full;
  logic [CHANNELS-1:0] buffer_queued;
  logic in_reset = 1'b1;

  hdp_seq_queue #(
      .NUM_CHANNELS(CHANNELS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_cmd(
      '{tag: push_tag, opcode: push_opcode, channel: push_channel, arg: '0, param: '0}
      ),
      .slot_free(slot_free),
      .reject_free(reject_free),
      .dispatch(dispatch),
      .dispatch_cmd(dispatch_cmd),
      .count(count),
      .full(full),
      .buffer_queued(buffer_queued)
  );

  always_ff @(posedge clk) in_reset <= 1'b0;

  always_comb begin
    if (in_reset) assume (!rst_n);
  end

endmodule

// Dispatch order of the queue. The tag of a push carries its slot and the slot's push number, and
// the queue contents are described completely, so the properties hold by induction.
module seq_queue_props
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    localparam int unsigned SLOTS = NUM_CHANNELS + 1,
    localparam int unsigned DEPTH = CMD_QUEUE_DEPTH
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        push,
    input hdp_cmd_t                    push_cmd,
    input logic                        full,
    input logic                        dispatch,
    input hdp_cmd_t                    dispatch_cmd,
    input logic     [             4:0] count,
    input hdp_cmd_t                    entry       [DEPTH],
    input logic     [NUM_CHANNELS-1:0] slot_free,
    input logic                        reject_free
);

  logic reset_seen_q = 1'b0;
  logic [SLOTS-1:0][5:0] push_number_q;
  logic [SLOTS-1:0][5:0] dispatch_number_q;
  logic [SLOTS-1:0] free;

  function automatic logic [1:0] slot_of(input logic [CMD_CHANNEL_W-1:0] channel);
    return (channel < CMD_CHANNEL_W'(NUM_CHANNELS)) ? 2'(channel) : 2'(NUM_CHANNELS);
  endfunction

  assign free = {reject_free, slot_free};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
      push_number_q <= '0;
      dispatch_number_q <= '0;
    end else begin
      if (push && !full) begin
        push_number_q[slot_of(push_cmd.channel)] <= push_number_q[slot_of(push_cmd.channel)] + 1'b1;
      end
      if (dispatch) begin
        dispatch_number_q[slot_of(dispatch_cmd.channel)] <=
            dispatch_number_q[slot_of(dispatch_cmd.channel)] + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (push) assume (!full);
    if (push)
      assume (push_cmd.tag == {slot_of(
          push_cmd.channel
      ), push_number_q[slot_of(
          push_cmd.channel
      )]});
  end

  // QUEUE CONTENTS
  // Entry k of slot s carries the slot's dispatch number plus the count of older entries of s.
  logic [DEPTH:0][SLOTS-1:0][5:0] older;

  always_comb begin
    older[0] = '0;
    for (int k = 0; k < DEPTH; k++) begin
      older[k+1] = older[k];
      if (5'(k) < count)
        older[k+1][slot_of(entry[k].channel)] = older[k][slot_of(entry[k].channel)] + 1'b1;
    end
  end

  always_comb begin
    if (reset_seen_q && rst_n) begin
      assert (count <= 5'(DEPTH));
      for (int k = 0; k < DEPTH; k++) begin
        if (5'(k) < count) begin
          assert (entry[k].tag[7:6] == slot_of(entry[k].channel));
          assert (entry[k].tag[5:0] == dispatch_number_q[slot_of(
              entry[k].channel
          )] + older[k][slot_of(
              entry[k].channel
          )]);
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert (push_number_q[s] == dispatch_number_q[s] + older[DEPTH][s]);
      end

      // commands of a slot leave in push order, with no gap and no repeat, and only to a free slot
      if (dispatch) begin
        assert (count != '0);
        assert (free[slot_of(dispatch_cmd.channel)]);
        assert (dispatch_cmd.tag[5:0] == dispatch_number_q[slot_of(dispatch_cmd.channel)]);
      end
    end
  end

endmodule

bind hdp_seq_queue seq_queue_props #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_cmd(push_cmd),
    .full(full),
    .dispatch(dispatch),
    .dispatch_cmd(dispatch_cmd),
    .count(count_q),
    .entry(entry_q),
    .slot_free(slot_free),
    .reject_free(reject_free)
);

// Completion FIFO alone, fed by slots that hold their records until taken.
module seq_compl_wrap
  import hdp_pkg::*;
#(
    localparam int unsigned SLOTS = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] finish,  // a slot finishes a command
    input logic             pop
);

  logic [SLOTS-1:0] record_valid_q;
  hdp_compl_t [SLOTS-1:0] record;
  logic [SLOTS-1:0] taken;
  logic head_valid;
  hdp_compl_t head;
  logic [4:0] count;
  logic written;

  hdp_seq_compl #(
      .SLOTS(SLOTS)
  ) u_compl (
      .clk(clk),
      .rst_n(rst_n),
      .record_valid(record_valid_q),
      .record(record),
      .taken(taken),
      .pop(pop),
      .head_valid(head_valid),
      .head(head),
      .count(count),
      .written(written)
  );

  logic in_reset = 1'b1;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign record[s] = '{
            tag: TAG_W'(s),
            channel: CHANNEL_W'(s),
            opcode: OP_STATUS,
            status: ST_OK
        };
  end

  // A slot holds its record until it is taken and then finishes its next command.
  always_ff @(posedge clk) begin
    in_reset <= 1'b0;
    if (!rst_n) begin
      record_valid_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (taken[s]) record_valid_q[s] <= 1'b0;
        else if (finish[s]) record_valid_q[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (in_reset) assume (!rst_n);
    if (pop) assume (head_valid);
    if (!in_reset && rst_n) begin
      assert (count <= 5'(COMPL_FIFO_DEPTH));
      if (written) assert (count < 5'(COMPL_FIFO_DEPTH));
      assert ((taken & ~record_valid_q) == '0);
      assert ((taken & (taken - 1'b1)) == '0);
      assert (head_valid == (count != '0));
    end
  end

endmodule

// Pointer bookkeeping of the FIFO, which makes the bounds inductive.
module seq_fifo_props #(
    parameter int unsigned ADDR_W  = 4,
    parameter int unsigned COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ ADDR_W-1:0] wr_ptr,
    input logic [ ADDR_W-1:0] rd_ptr,
    input logic [COUNT_W-1:0] stored,
    input logic               head_valid
);

  localparam int unsigned DEPTH = 1 << ADDR_W;

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (reset_seen_q && rst_n) begin
      assert (stored + COUNT_W'(head_valid) <= COUNT_W'(DEPTH));
      assert (ADDR_W'(stored) == ADDR_W'(wr_ptr - rd_ptr));
      if (!head_valid) assert (stored == '0);
    end
  end

endmodule

bind hdp_fifo seq_fifo_props #(
    .ADDR_W (ADDR_W),
    .COUNT_W(COUNT_W)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .wr_ptr(wr_ptr_q),
    .rd_ptr(rd_ptr_q),
    .stored(stored_q),
    .head_valid(head_valid_q)
);
