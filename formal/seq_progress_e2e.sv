// Bound from the push of one command to its record at the head of the completion FIFO, one channel.
module seq_progress_e2e
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned POP_MAX = 2,
    parameter int unsigned SLOT_LAST = 52,  // largest channel slot age in the cycle of its write
    localparam int unsigned DEPTH = CMD_QUEUE_DEPTH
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

    // slots, 0 for channel 0 and 1 for refused channel fields
    input logic             slot_busy,
    input logic [15:0]      slot_age,
    input logic             reject_busy,
    input logic [ 1:0]      record_valid,
    input logic [ 1:0]      taken,
    input logic [ 1:0]      waiting,
    input logic [ 1:0][1:0] older,

    // completion FIFO and its reader
    input logic [4:0] fifo_stored,
    input logic       fifo_head_valid,
    input logic       pop,
    input logic [7:0] pop_wait
);

  // COSTS
  // A refused record waits at most as long as a channel record in PH_DONE. Each command ahead in
  // its slot costs its hold time and two cycles, the free cycle after its write and a dispatch of
  // an older command of the other slot.
  localparam int unsigned REJECT_LAST = 2 * POP_MAX + 2;
  localparam int unsigned CHANNEL_STEP = SLOT_LAST + 3;
  localparam int unsigned REJECT_STEP = REJECT_LAST + 3;
  localparam int unsigned READ_MAX = (COMPL_FIFO_DEPTH - 1) * (POP_MAX + 1) + 1;

  if (CHANNELS != 1) begin : g_channels_check
    $error("seq_progress_e2e holds for one channel only");
  end

  localparam logic [1:0] IN_QUEUE = 2'd0;
  localparam logic [1:0] IN_SLOT = 2'd1;
  localparam logic [1:0] IN_FIFO = 2'd2;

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
  logic channel_ahead;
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

  // A channel record ahead of the refused one, by the age order of the completion select.
  assign channel_ahead = record_valid[0] && (!waiting[1] || (waiting[0] && older[0][1]));

  always_comb begin
    if (full && channel_ahead) reject_left = 8'(2 * POP_MAX + 2) - pop_wait;
    else if (full || channel_ahead) reject_left = 8'(POP_MAX + 1) - pop_wait;
    else reject_left = '0;
  end

  always_comb begin
    if (rst_n) begin
      assert (queue_count <= 5'(DEPTH));
      assert (record_valid[1] == reject_busy);
      if (waiting == 2'b11) assert (older[0][1] != older[1][0]);
      if (reject_busy) begin
        assert (waiting[1] == (reject_age != '0));
        assert (32'(reject_age) + 32'(reject_left) <= REJECT_LAST);
      end
    end
  end

  // TRACKED COMMAND
  logic tracking_q;
  logic reject_q;  // it goes to the refused slot
  logic [1:0] where_q;
  logic [3:0] index_q;
  logic [4:0] position_q;  // records ahead of it in the FIFO
  logic missed_q;  // its slot was free and kept its commands queued
  logic [15:0] elapsed_q;
  logic [15:0] bound_q;

  logic own_busy;
  logic [7:0] own_age;
  logic [7:0] own_last;
  logic [7:0] own_step;
  logic own_dispatch;
  logic [4:0] ahead_queued;  // commands of its slot ahead of it in the queue
  logic [4:0] ahead_at_push;
  logic [15:0] left;

  always_comb begin
    own_busy = reject_q ? reject_busy : slot_busy;
    own_age = reject_q ? reject_age : 8'(slot_age);
    own_last = reject_q ? 8'(REJECT_LAST) : 8'(SLOT_LAST);
    own_step = reject_q ? 8'(REJECT_STEP) : 8'(CHANNEL_STEP);
    own_dispatch = dispatch && ((entry[pick].channel != '0) == reject_q);

    ahead_queued = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (k < 32'(index_q) && 5'(k) < queue_count && (entry[k].channel != '0) == reject_q) begin
        ahead_queued = ahead_queued + 1'b1;
      end
    end

    ahead_at_push = (push_channel != '0) ? 5'(reject_busy) : 5'(slot_busy);
    for (int k = 0; k < DEPTH; k++) begin
      if (5'(k) < queue_count && (entry[k].channel != '0) == (push_channel != '0)) begin
        ahead_at_push = ahead_at_push + 1'b1;
      end
    end
  end

  // Cycles left up to the record at the FIFO head, at the latest.
  always_comb begin
    unique case (where_q)
      IN_QUEUE: begin
        if (own_busy) begin
          left = 16'(own_last - own_age) + 16'(ahead_queued + 1'b1) * 16'(own_step) + 16'(READ_MAX);
        end else begin
          left = 16'(own_last) + 16'd2 - 16'(missed_q) + 16'(ahead_queued) * 16'(own_step) +
              16'(READ_MAX);
        end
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
      missed_q   <= 1'b0;
    end else if (!tracking_q) begin
      missed_q <= 1'b0;
      if (accepted && track) begin
        tracking_q <= 1'b1;
        reject_q <= (push_channel != '0);
        where_q <= IN_QUEUE;
        index_q <= 4'(queue_count - 5'(dispatch));
        elapsed_q <= 16'd1;
        bound_q <= 16'(ahead_at_push + 1'b1) * ((push_channel != '0) ? 16'(REJECT_STEP) :
            16'(CHANNEL_STEP)) + 16'(READ_MAX) + 16'd1;
      end
    end else begin
      elapsed_q <= elapsed_q + 1'b1;
      missed_q  <= (where_q == IN_QUEUE) && !own_busy && !own_dispatch;
      unique case (where_q)
        IN_QUEUE: begin
          if (dispatch && pick == index_q) where_q <= IN_SLOT;
          else if (dispatch && pick < index_q) index_q <= index_q - 1'b1;
        end
        IN_SLOT: begin
          if (taken[reject_q]) begin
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
      if (where_q == IN_QUEUE) begin
        assert (5'(index_q) < queue_count);
        assert ((entry[index_q].channel != '0) == reject_q);
      end
      if (where_q == IN_SLOT) assert (own_busy);
      if (where_q == IN_FIFO) assert (6'(position_q) < fifo_count);
      if (own_busy) assert (own_age <= own_last);
      if (missed_q) assert (where_q == IN_QUEUE && !own_busy && own_dispatch && pick <= index_q);
      assert (32'(elapsed_q) + 32'(left) <= 32'(bound_q));
    end
  end

  // REACHABILITY
  // A channel command pushed behind another of its slot, whose record is written behind others.
  logic behind_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !tracking_q) behind_q <= 1'b0;
    else if (where_q == IN_SLOT && taken[reject_q] && fifo_count > 6'(popped)) behind_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && tracking_q) begin
      cover (!reject_q && bound_q > 16'(2 * CHANNEL_STEP + READ_MAX) && behind_q &&
             where_q == IN_FIFO && position_q == '0);
    end
  end

endmodule

bind seq_progress_wrap seq_progress_e2e #(
    .CHANNELS(CHANNELS),
    .POP_MAX (POP_MAX)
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
    .slot_busy(!u_seq.slot_free[0]),
    .slot_age(u_seq.g_slot[0].u_slot.u_progress.age_q),
    .reject_busy(u_seq.reject_busy_q),
    .record_valid(u_seq.record_valid),
    .taken(u_seq.record_taken),
    .waiting(u_seq.u_compl.waiting_q),
    .older(u_seq.u_compl.older_q),
    .fifo_stored(u_seq.u_compl.u_fifo.stored_q),
    .fifo_head_valid(u_seq.u_compl.u_fifo.head_valid_q),
    .pop(compl_pop),
    .pop_wait(pop_wait_q)
);
