// Bound from the push of one command to its record at the head of the completion FIFO.
module seq_progress_e2e
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned POP_MAX = 2,
    parameter int unsigned SLOT_LAST = 52,  // largest channel slot age in the cycle of its write
    localparam int unsigned DEPTH = CMD_QUEUE_DEPTH,
    localparam int unsigned SLOTS = CHANNELS + 1,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // push and the command queue
    input logic                         accepted,
    input logic                         track,
    input logic     [CMD_CHANNEL_W-1:0] push_channel,
    input logic     [              4:0] queue_count,
    input hdp_cmd_t                     entry       [DEPTH],
    input logic                         dispatch,
    input logic     [              3:0] pick,

    // slots, the last one for refused channel fields
    input logic [CHANNELS-1:0]            slot_busy,
    input logic [CHANNELS-1:0][     15:0] slot_age,
    input logic                           reject_busy,
    input logic [   SLOTS-1:0]            record_valid,
    input logic [   SLOTS-1:0]            taken,
    input logic [   SLOTS-1:0]            waiting,
    input logic [   SLOTS-1:0][SLOTS-1:0] older,

    // completion FIFO and its reader
    input logic [4:0] fifo_stored,
    input logic       fifo_head_valid,
    input logic       pop,
    input logic [7:0] pop_wait
);

  // COSTS
  // A refused record waits at most as long as a channel record in PH_DONE. Each command ahead in
  // its slot costs its hold time and the free cycle after its write, in which the next one is
  // dispatched. Each older command of another slot can take one dispatch cycle.
  localparam int unsigned REJECT_LAST = SLOTS * (POP_MAX + 1);
  localparam int unsigned READ_MAX = (COMPL_FIFO_DEPTH - 1) * (POP_MAX + 1) + 1;

  localparam logic [1:0] IN_QUEUE = 2'd0;
  localparam logic [1:0] IN_SLOT = 2'd1;
  localparam logic [1:0] IN_FIFO = 2'd2;

  function automatic logic [SLOT_W-1:0] slot_of(input logic [CMD_CHANNEL_W-1:0] channel);
    return (channel < CMD_CHANNEL_W'(CHANNELS)) ? SLOT_W'(channel) : SLOT_W'(CHANNELS);
  endfunction

  // FIFO
  logic [5:0] fifo_count;
  logic full;
  logic popped;

  assign fifo_count = 6'(fifo_stored) + 6'(fifo_head_valid);
  assign full = (fifo_count == 6'd16);
  assign popped = pop && fifo_head_valid;

  // REFUSED SLOT
  // The refused slot holds a command from the cycle after its dispatch up to its write.
  logic reject_busy_q;
  logic [7:0] reject_run_q;
  logic [7:0] reject_age;
  logic [3:0] reject_ahead;
  logic [7:0] reject_left;

  assign reject_age = reject_busy_q ? reject_run_q + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_busy_q <= 1'b0;
      reject_run_q  <= '0;
    end else begin
      reject_busy_q <= reject_busy;
      reject_run_q  <= reject_age;
    end
  end

  always_comb begin
    reject_ahead = 4'(full);
    for (int j = 0; j < CHANNELS; j++) begin
      if (record_valid[j] && older[j][CHANNELS]) reject_ahead = reject_ahead + 1'b1;
    end
    reject_left = (reject_ahead != '0) ? 8'(reject_ahead) * 8'(POP_MAX + 1) - pop_wait : '0;
  end

  always_comb begin
    if (rst_n) begin
      assert (queue_count <= 5'(DEPTH));
      if (reject_busy) begin
        assert (waiting[CHANNELS] == (reject_age != '0));
        assert (32'(reject_age) + 32'(reject_left) <= REJECT_LAST);
      end
    end
  end

  // TRACKED COMMAND
  logic tracking_q;
  logic [SLOT_W-1:0] slot_q;  // its slot
  logic [1:0] where_q;
  logic [3:0] index_q;
  logic [4:0] position_q;  // records ahead of it in the FIFO
  logic [15:0] elapsed_q;
  logic [15:0] bound_q;

  logic reject;
  logic own_busy;
  logic [7:0] own_age;
  logic [7:0] own_last;
  logic [4:0] ahead_queued;  // commands of its slot ahead of it in the queue
  logic [4:0] others_queued;  // commands of other slots ahead of it in the queue
  logic [SLOT_W-1:0] push_slot;
  logic push_busy;
  logic [7:0] push_last;
  logic [4:0] ahead_at_push;
  logic [4:0] others_at_push;
  logic [15:0] left;

  assign reject = (slot_q == SLOT_W'(CHANNELS));
  assign push_slot = slot_of(push_channel);

  always_comb begin
    own_busy = reject ? reject_busy : slot_busy[slot_q];
    own_age = reject ? reject_age : 8'(slot_age[slot_q]);
    own_last = reject ? 8'(REJECT_LAST) : 8'(SLOT_LAST);
    push_busy = (push_slot == SLOT_W'(CHANNELS)) ? reject_busy : slot_busy[push_slot];
    push_last = (push_slot == SLOT_W'(CHANNELS)) ? 8'(REJECT_LAST) : 8'(SLOT_LAST);

    ahead_queued = '0;
    others_queued = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (k < 32'(index_q) && 5'(k) < queue_count) begin
        if (slot_of(entry[k].channel) == slot_q) ahead_queued = ahead_queued + 1'b1;
        else others_queued = others_queued + 1'b1;
      end
    end

    ahead_at_push  = 5'(push_busy);
    others_at_push = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (5'(k) < queue_count) begin
        if (slot_of(entry[k].channel) == push_slot) ahead_at_push = ahead_at_push + 1'b1;
        else others_at_push = others_at_push + 1'b1;
      end
    end
  end

  // Cycles left up to the record at the FIFO head, at the latest.
  always_comb begin
    unique case (where_q)
      IN_QUEUE: begin
        left = (own_busy ? 16'(own_last - own_age) + 16'd1 : '0) +
            16'(ahead_queued) * (16'(own_last) + 16'd2) + 16'(others_queued) + 16'd1 +
            16'(own_last) + 16'(READ_MAX);
      end
      IN_SLOT: left = 16'(own_last - own_age) + 16'(READ_MAX);
      default: begin
        left = 16'(position_q) * 16'(POP_MAX + 1) - ((position_q != '0) ? 16'(pop_wait) : '0);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (!tracking_q) begin
      if (accepted && track) begin
        tracking_q <= 1'b1;
        slot_q <= push_slot;
        where_q <= IN_QUEUE;
        index_q <= 4'(queue_count - 5'(dispatch));
        elapsed_q <= 16'd1;
        bound_q <= 16'(ahead_at_push + 1'b1) * (16'(push_last) + 16'd2) + 16'(others_at_push) +
            16'(READ_MAX) + 16'd1;
      end
    end else begin
      elapsed_q <= elapsed_q + 1'b1;
      unique case (where_q)
        IN_QUEUE: begin
          if (dispatch && pick == index_q) where_q <= IN_SLOT;
          else if (dispatch && pick < index_q) index_q <= index_q - 1'b1;
        end
        IN_SLOT: begin
          if (taken[slot_q]) begin
            where_q <= IN_FIFO;
            position_q <= 5'(fifo_count - 6'(popped));
          end
        end
        default: begin
          if (position_q == '0) tracking_q <= 1'b0;
          else if (popped) position_q <= position_q - 1'b1;
        end
      endcase
    end
  end

  // BOUND
  always_comb begin
    if (rst_n && tracking_q) begin
      assert (elapsed_q <= bound_q);

      assert (where_q != 2'd3);
      assert (32'(slot_q) <= CHANNELS);
      if (where_q == IN_QUEUE) begin
        assert (5'(index_q) < queue_count);
        assert (slot_of(entry[index_q].channel) == slot_q);
      end
      if (where_q == IN_SLOT) assert (own_busy);
      if (where_q == IN_FIFO) assert (6'(position_q) < fifo_count);
      if (own_busy) assert (own_age <= own_last);
      assert (32'(elapsed_q) + 32'(left) <= 32'(bound_q));
    end
  end

  // REACHABILITY
  // A channel command pushed behind another of its slot, whose record is written behind others.
  logic behind_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !tracking_q) behind_q <= 1'b0;
    else if (where_q == IN_SLOT && taken[slot_q] && fifo_count > 6'(popped)) behind_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && tracking_q) begin
      cover (!reject && bound_q > 16'(2 * (SLOT_LAST + 2) + READ_MAX) && behind_q &&
             where_q == IN_FIFO && position_q == '0);
    end
  end

endmodule

bind seq_progress_wrap seq_progress_e2e #(
    .CHANNELS (CHANNELS),
    .POP_MAX  (POP_MAX),
    .SLOT_LAST(AGE_MAX - 1)
) u_e2e (
    .clk(clk),
    .rst_n(rst_n),
    .accepted(push && !cmd.full),
    .track(track),
    .push_channel(push_channel),
    .queue_count(u_seq.u_queue.count_q),
    .entry(u_seq.u_queue.entry_q),
    .dispatch(u_seq.dispatch),
    .pick(u_seq.u_queue.pick),
    .slot_busy(~u_seq.slot_free),
    .slot_age(slot_age),
    .reject_busy(u_seq.reject_busy_q),
    .record_valid(u_seq.record_valid),
    .taken(u_seq.record_taken),
    .waiting(u_seq.u_compl.waiting_q),
    .older(u_seq.u_compl.older),
    .fifo_stored(u_seq.u_compl.u_fifo.stored_q),
    .fifo_head_valid(u_seq.u_compl.u_fifo.head_valid_q),
    .pop(compl_pop),
    .pop_wait(pop_wait_q)
);
