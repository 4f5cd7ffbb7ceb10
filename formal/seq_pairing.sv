// Pairing lock and copy of the sequencer, for the model checker.
module seq_pairing_props
  import hdp_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned CROSS_TERMS  = 2,
    localparam int unsigned SLOTS        = NUM_CHANNELS + 1,
    localparam int unsigned DEPTH        = CMD_QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic           push,
    input hdp_cmd_t       push_cmd,
    input logic           full,
    input logic     [4:0] queue_count,
    input hdp_cmd_t       entry      [DEPTH],

    input logic       [SLOTS-1:0] record_taken,
    input hdp_compl_t [SLOTS-1:0] record,

    input hdp_pairing_t [NUM_CHANNELS-1:0] pairing,
    input logic         [NUM_CHANNELS-1:0] solve_running,
    input logic         [NUM_CHANNELS-1:0] solve_pending,
    input logic                            solve_req,
    input hdp_job_t                        solve_job
);

  localparam int TERMS = int'(CROSS_TERMS);

  function automatic hdp_pairing_t built(input hdp_pairing_t value);
    built = PAIRING_NONE;
    for (int term = 0; term < TERMS; term++) built[term] = value[term];
  endfunction

  // SOLVES OF EACH CHANNEL
  // pushed and not yet written into the completion FIFO, and the pairing at the last push
  logic [NUM_CHANNELS-1:0][4:0] solves_q;
  hdp_pairing_t [NUM_CHANNELS-1:0] pushed_q;
  logic [NUM_CHANNELS-1:0][4:0] queued;

  logic [NUM_CHANNELS-1:0] solve_pushed;
  logic [NUM_CHANNELS-1:0] solve_written;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_count
    assign solve_pushed[c] = push && !full && push_cmd.opcode == OP_SOLVE &&
        push_cmd.channel == CMD_CHANNEL_W'(c);
    assign solve_written[c] = record_taken[c] && record[c].opcode == OP_SOLVE;

    always_ff @(posedge clk) begin
      if (!rst_n) solves_q[c] <= '0;
      else solves_q[c] <= solves_q[c] + 5'(solve_pushed[c]) - 5'(solve_written[c]);
      if (solve_pushed[c]) pushed_q[c] <= pairing[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      queued[c] = '0;
      for (int k = 0; k < DEPTH; k++) begin
        if (5'(k) < queue_count && entry[k].opcode == OP_SOLVE &&
            entry[k].channel == CMD_CHANNEL_W'(c)) begin
          queued[c] = queued[c] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        // a PAIRING write is refused exactly while a SOLVE of the channel is pending
        assert (solve_pending[c] == (solves_q[c] != '0));
        // the register still holds the value of the push
        if (solves_q[c] != '0) assert (pairing[c] == pushed_q[c]);
        // induction invariant
        assert (solves_q[c] == queued[c] + 5'(solve_running[c]));
      end

      // a SOLVE job carries the pairing of its push
      if (solve_req && solve_job.kind == JOB_SOLVE) begin
        assert (32'(solve_job.channel) < NUM_CHANNELS);
        assert (solve_job.pairing == built(pushed_q[solve_job.channel]));
      end
    end
  end

endmodule

// Pairing copy of one slot and the legality of every SOLVE it runs.
module seq_slot_pairing_props
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic         [2:0] phase,
    input hdp_cmd_t           cmd,
    input hdp_job_t           job,
    input hdp_pairing_t       pairing,
    input hdp_pairing_t       pairing_copy
);

  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_LEASE = 3'd2;
  localparam logic [2:0] PH_JOB = 3'd3;
  localparam int TERMS = int'(CROSS_TERMS);

  hdp_pairing_t pairing_built;
  logic legal;

  always_comb begin
    pairing_built = PAIRING_NONE;
    for (int term = 0; term < TERMS; term++) pairing_built[term] = pairing[term];
  end

  // The ranges of the specification, written out per field value.
  always_comb begin
    legal = 1'b1;
    for (int term = 0; term < CROSS_TERMS_MAX; term++) begin
      if (pairing_copy[term].enable) begin
        if (term >= TERMS) legal = 1'b0;
        if (32'(pairing_copy[term].delay) >= MEMORY_DEPTH) legal = 1'b0;
        if (!(pairing_copy[term].offset inside {3'b111, 3'b001, 3'b010, 3'b011})) legal = 1'b0;
        for (int other = 0; other < CROSS_TERMS_MAX; other++) begin
          if (other != term && pairing_copy[other].enable &&
              pairing_copy[other][XTERM_FIELD_W-2:1] == pairing_copy[term][XTERM_FIELD_W-2:1]) begin
            legal = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && phase != PH_IDLE && cmd.opcode == OP_SOLVE) begin
      assert (pairing_copy == pairing_built);
      if (phase inside {PH_LEASE, PH_JOB}) begin
        assert (job.kind == JOB_SOLVE);
        assert (job.pairing == pairing_copy);
        assert (legal);
      end
    end
  end

endmodule

bind hdp_seq seq_pairing_props #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .CROSS_TERMS (CROSS_TERMS)
) u_pairing_props (
    .clk(clk),
    .rst_n(rst_n),
    .push(cmd.push),
    .push_cmd(cmd.cmd),
    .full(cmd.full),
    .queue_count(cmd.queue_count),
    .entry(u_queue.entry_q),
    .record_taken(record_taken),
    .record(record),
    .pairing(pairing),
    .solve_running(solve_running),
    .solve_pending(cmd.solve_pending),
    .solve_req(solve_job.req),
    .solve_job(solve_job.job)
);

bind hdp_seq_slot seq_slot_pairing_props #(
    .MEMORY_DEPTH(MEMORY_DEPTH),
    .CROSS_TERMS (CROSS_TERMS)
) u_pairing_props (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase_q),
    .cmd(cmd_q),
    .job(job_q),
    .pairing(pairing),
    .pairing_copy(pairing_q)
);
