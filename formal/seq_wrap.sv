// Sequencer with free engines and sample path, for the model checker.
module seq_wrap
  import hdp_pkg::*;
#(
    parameter  int unsigned CHANNELS = 2,
    localparam int unsigned ENGINES  = 3
) (
    input logic clk,
    input logic rst_n,

    // commands, whose tags are constrained by the properties
    input logic                            push,
    input logic        [        TAG_W-1:0] push_tag,
    input hdp_opcode_e                     push_opcode,
    input logic        [CMD_CHANNEL_W-1:0] push_channel,
    input logic        [    CMD_ARG_W-1:0] push_arg,
    input logic        [             31:0] push_param,
    input logic                            compl_pop,

    input logic [CHANNELS-1:0] plim_trip,
    input logic [        31:0] wait_timeout,
    input logic [        31:0] lease_timeout,

    // engines, index 0 capture, 1 alignment, 2 solver
    input logic        [ENGINES-1:0] job_ready,
    input logic        [ENGINES-1:0] job_done,
    input hdp_status_e [ENGINES-1:0] job_status,
    input logic        [   FP_W-1:0] solve_ep,
    input logic                      solve_ep_rose,
    input logic                      solve_ep_close,

    // sample path
    input logic [CHANNELS-1:0]                     tag_issued,
    input logic [CHANNELS-1:0][SAMPLE_INDEX_W-1:0] sample_index,
    input logic [CHANNELS-1:0]                     lut_swapped,
    input logic [CHANNELS-1:0]                     poly_swapped,

    // PAIRING writes, refused while a SOLVE of the channel is pending as the registers do
    input logic         [CHANNELS-1:0] pairing_write,
    input hdp_pairing_t [CHANNELS-1:0] pairing_data
);

  hdp_cfg_if #(.NUM_CHANNELS(CHANNELS)) cfg ();
  hdp_cmd_if #(.NUM_CHANNELS(CHANNELS)) cmd ();
  hdp_bank_if #(.NUM_CHANNELS(CHANNELS)) bank ();
  hdp_job_if cap_job ();
  hdp_job_if align_job ();
  hdp_job_if solve_job ();

  hdp_seq #(
      .NUM_CHANNELS(CHANNELS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .cmd(cmd.seq),
      .bank(bank.seq),
      .plim_trip(plim_trip),
      .cap_job(cap_job.seq),
      .align_job(align_job.seq),
      .solve_job(solve_job.seq)
  );

  // ENVIRONMENT
  // Pushes to a full queue and pops of an empty FIFO are left free, because both are ignored.
  // The timeouts are registers that firmware sets before it pushes commands, so they are taken
  // in reset and held.
  logic in_reset = 1'b1;
  logic [31:0] wait_timeout_q;
  logic [31:0] lease_timeout_q;

  always_ff @(posedge clk) begin
    in_reset <= 1'b0;
    if (!rst_n) begin
      wait_timeout_q  <= wait_timeout;
      lease_timeout_q <= lease_timeout;
    end
  end

  always_comb begin
    if (in_reset) assume (!rst_n);
  end

  assign cmd.push = push;
  assign cmd.cmd = '{
          tag: push_tag,
          opcode: push_opcode,
          channel: push_channel,
          arg: push_arg,
          param: push_param
      };
  assign cmd.compl_pop = compl_pop;

  assign cfg.glob = '{
          conv_threshold: '0,
          singular_threshold: '0,
          verify_margin: '0,
          verify_floor: '0,
          ep_peak: '0,
          align_min_peak: '0,
          wait_timeout: wait_timeout_q,
          lease_timeout: lease_timeout_q,
          align_corr_len: '0
      };
  hdp_pairing_t [CHANNELS-1:0] pairing_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (!rst_n) pairing_q[c] <= PAIRING_NONE;
      else if (pairing_write[c] && !cmd.solve_pending[c]) pairing_q[c] <= pairing_data[c];
    end
  end

  // The registers hand a push on in the access phase of the CMD_WORD1 write, in which no other
  // transfer can start, so a PAIRING write never meets a push.
  always_comb begin
    if (push) assume (pairing_write == '0);
  end

  always_comb begin
    cfg.chan = '0;
    for (int c = 0; c < CHANNELS; c++) cfg.chan[c].pairing = pairing_q[c];
  end

  assign bank.armed = '0;
  assign bank.tag_issued = tag_issued;
  assign bank.sample_index = sample_index;
  assign bank.lut_swapped = lut_swapped;
  assign bank.poly_swapped = poly_swapped;
  assign bank.lut_active = '0;
  assign bank.poly_active = '0;

  assign cap_job.ready = job_ready[0];
  assign cap_job.done = job_done[0];
  assign cap_job.status = job_status[0];
  assign cap_job.ep = '0;
  assign cap_job.ep_rose = 1'b0;
  assign cap_job.ep_close = 1'b0;
  assign cap_job.busy = 1'b0;
  assign align_job.ready = job_ready[1];
  assign align_job.done = job_done[1];
  assign align_job.status = job_status[1];
  assign align_job.ep = '0;
  assign align_job.ep_rose = 1'b0;
  assign align_job.ep_close = 1'b0;
  assign align_job.busy = 1'b0;
  assign solve_job.ready = job_ready[2];
  assign solve_job.done = job_done[2];
  assign solve_job.status = job_status[2];
  assign solve_job.ep = solve_ep;
  assign solve_job.ep_rose = solve_ep_rose;
  assign solve_job.ep_close = solve_ep_close;
  assign solve_job.busy = 1'b0;

endmodule

module seq_props
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    localparam int unsigned SLOTS = NUM_CHANNELS + 1,
    localparam int unsigned DEPTH = CMD_QUEUE_DEPTH,
    localparam int unsigned ENGINES = 3,
    localparam int unsigned INDEX_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // queue
    input logic               push,
    input hdp_cmd_t           push_cmd,
    input logic               full,
    input logic               dispatch,
    input hdp_cmd_t           dispatch_cmd,
    input logic     [    4:0] queue_count,
    input hdp_cmd_t           entry       [DEPTH],

    // slots and completions
    input logic       [SLOTS-1:0] slot_busy,
    input logic       [SLOTS-1:0] record_valid,
    input logic       [SLOTS-1:0] record_taken,
    input hdp_compl_t [SLOTS-1:0] record,
    input logic                   compl_pushed,
    input logic                   compl_pop,
    input logic                   compl_valid,
    input logic       [      4:0] compl_count,
    input logic       [      3:0] fifo_wr_ptr,
    input logic       [      3:0] fifo_rd_ptr,
    input logic       [      4:0] fifo_stored,
    input logic                   fifo_head_valid,

    // lease
    input logic [NUM_CHANNELS-1:0] lease_held,
    input logic [NUM_CHANNELS-1:0] capture_valid,
    input logic [NUM_CHANNELS-1:0] lease_request,
    input logic [NUM_CHANNELS-1:0] lease_capture,
    input logic [NUM_CHANNELS-1:0] lease_release,
    input logic [NUM_CHANNELS-1:0] clear,
    input logic [NUM_CHANNELS-1:0] fault,
    input logic [NUM_CHANNELS-1:0] owned_any,
    input logic [NUM_CHANNELS-1:0] buffer_active,
    input logic                    lease_valid,
    input logic [     INDEX_W-1:0] lease_owner,
    input logic [            31:0] lease_idle,
    input logic [            31:0] lease_timeout,
    input logic                    tag_valid,
    input logic [     INDEX_W-1:0] tag_channel,

    // engines
    input logic     [     ENGINES-1:0][           1:0] engine_state,
    input logic     [     ENGINES-1:0][     INDEX_W-1:0] engine_owner,
    input logic     [     ENGINES-1:0][NUM_CHANNELS-1:0] engine_owned,
    input hdp_job_t [NUM_CHANNELS-1:0]                 job,
    input logic     [     ENGINES-1:0]                 job_req,
    input logic     [     ENGINES-1:0]                 job_ready,
    input hdp_job_t [     ENGINES-1:0]                 engine_job
);

  logic past_valid_q;
  logic checks_on;

  assign checks_on = rst_n;

  function automatic logic [SLOT_W-1:0] slot_of(input logic [CMD_CHANNEL_W-1:0] channel);
    return (channel < CMD_CHANNEL_W'(NUM_CHANNELS)) ? SLOT_W'(channel) : SLOT_W'(NUM_CHANNELS);
  endfunction

  // COMMAND NUMBERS
  // A command's tag is its push number among the commands of its slot.
  logic [SLOTS-1:0][TAG_W-1:0] push_number_q;
  logic [SLOTS-1:0][TAG_W-1:0] dispatch_number_q;
  logic [SLOTS-1:0][TAG_W-1:0] written_number_q;
  logic [SLOTS-1:0] outstanding_q;  // dispatched and not yet written into the FIFO
  logic [SLOTS-1:0][TAG_W-1:0] dispatched_tag_q;
  logic accepted;
  logic [SLOT_W-1:0] push_slot;
  logic [SLOT_W-1:0] dispatch_slot;

  assign accepted = push && !full;
  assign push_slot = slot_of(push_cmd.channel);
  assign dispatch_slot = slot_of(dispatch_cmd.channel);

  always_ff @(posedge clk) begin
    past_valid_q <= checks_on;
    if (!rst_n) begin
      push_number_q <= '0;
      dispatch_number_q <= '0;
      written_number_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (accepted) push_number_q[push_slot] <= push_number_q[push_slot] + 1'b1;
      if (dispatch) dispatch_number_q[dispatch_slot] <= dispatch_number_q[dispatch_slot] + 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (dispatch && dispatch_slot == SLOT_W'(s)) begin
          outstanding_q[s] <= 1'b1;
          dispatched_tag_q[s] <= dispatch_cmd.tag;
        end
        if (record_taken[s]) begin
          outstanding_q[s] <= 1'b0;
          written_number_q[s] <= written_number_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (accepted) assume (push_cmd.tag == push_number_q[push_slot]);
  end

  // QUEUE CONTENTS
  // Entry k of slot s carries the slot's dispatch number plus the count of older entries of s.
  logic [DEPTH:0][SLOTS-1:0][TAG_W-1:0] older;

  always_comb begin
    older[0] = '0;
    for (int k = 0; k < DEPTH; k++) begin
      older[k+1] = older[k];
      if (5'(k) < queue_count)
        older[k+1][slot_of(entry[k].channel)] = older[k][slot_of(entry[k].channel)] + 1'b1;
    end
  end

  always_comb begin
    if (checks_on) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (5'(k) < queue_count) begin
          assert (entry[k].tag == dispatch_number_q[slot_of(
              entry[k].channel
          )] + older[k][slot_of(
              entry[k].channel
          )]);
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert (push_number_q[s] == dispatch_number_q[s] + older[DEPTH][s]);
        assert (dispatch_number_q[s] == written_number_q[s] + TAG_W'(outstanding_q[s]));
        if (outstanding_q[s]) begin
          assert (dispatched_tag_q[s] == written_number_q[s]);
          assert (record[s].tag == dispatched_tag_q[s]);
        end
      end
    end
  end

  // QUEUE ORDER
  always_comb begin
    if (checks_on) begin
      assert (queue_count <= 5'(DEPTH));
      if (dispatch) begin
        assert (queue_count != '0);
        assert (!slot_busy[dispatch_slot]);
        // commands of a slot leave in push order, with no gap and no repeat
        assert (dispatch_cmd.tag == dispatch_number_q[dispatch_slot]);
      end
    end
  end

  // COMPLETION RECORDS
  always_comb begin
    if (checks_on) begin
      assert (compl_count <= 5'(COMPL_FIFO_DEPTH));
      if (compl_pushed) assert (compl_count < 5'(COMPL_FIFO_DEPTH));
      assert (compl_valid == (compl_count != '0));
      assert ((record_taken & ~record_valid) == '0);
      assert ((record_taken & (record_taken - 1'b1)) == '0);
      assert (compl_pushed == (record_taken != '0));

      // pointers of the FIFO behind the head register
      assert (fifo_stored + 5'(fifo_head_valid) <= 5'(COMPL_FIFO_DEPTH));
      assert (4'(fifo_stored) == 4'(fifo_wr_ptr - fifo_rd_ptr));
      if (!fifo_head_valid) assert (fifo_stored == '0);

      for (int s = 0; s < SLOTS; s++) begin
        // a slot is busy exactly while its command has no record, so there is one record per
        // command, and the record is that command's
        assert (slot_busy[s] == outstanding_q[s]);
        if (record_taken[s]) begin
          assert (outstanding_q[s]);
          assert (record[s].tag == dispatched_tag_q[s]);
          assert (record[s].tag == written_number_q[s]);
        end
      end
    end
  end

  // LEASE TIMING
  // quiet is the number of cycles the present owner has held the lease with no buffer command
  // queued or running, up to the cycle before this one.
  logic [NUM_CHANNELS-1:0] held_prev_q;
  logic [31:0] run_q;
  logic [31:0] quiet;
  logic owner_quiet;
  logic others_waiting;
  logic timeout_due;
  logic [NUM_CHANNELS-1:0] end_event;
  logic [NUM_CHANNELS-1:0] end_event_q;
  logic timeout_due_q;
  logic [NUM_CHANNELS-1:0] fault_busy_q;

  assign quiet = (lease_held == held_prev_q) ? run_q : '0;
  assign owner_quiet = (lease_held != '0) && ((lease_held & buffer_active) == '0);
  assign others_waiting = |(lease_request & ~lease_held);
  assign timeout_due = owner_quiet && others_waiting && (quiet >= lease_timeout);

  // the events after which the specification ends a lease
  assign end_event = lease_release | (lease_request & lease_capture) | clear | (fault & ~owned_any) |
      {NUM_CHANNELS{timeout_due}};

  always_ff @(posedge clk) begin
    held_prev_q <= lease_held;
    end_event_q <= end_event;
    timeout_due_q <= timeout_due;
    fault_busy_q <= fault & owned_any;
    if (!rst_n || !owner_quiet) run_q <= '0;
    else if (lease_held != held_prev_q) run_q <= 32'd1;
    else if (run_q != '1) run_q <= run_q + 1'b1;
  end

  // LEASE
  always_comb begin
    if (checks_on) begin
      assert ((lease_held & (lease_held - 1'b1)) == '0);

      // no channel but the holder has a valid capture
      if (lease_held != '0) assert ((capture_valid & ~lease_held) == '0);

      // buffer jobs start only for the holder
      for (int e = 0; e < ENGINES; e++) begin
        if (job_req[e] && job_ready[e]) begin
          assert (32'(engine_job[e].channel) < NUM_CHANNELS);
          assert ((lease_held & (NUM_CHANNELS'(1) << engine_job[e].channel)) != '0);
        end
      end

      if (past_valid_q) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          // a lease ends only on the events the specification lists
          if (held_prev_q[c] && !lease_held[c]) assert (end_event_q[c]);
          // a channel in FAULT keeps the lease while an engine still holds its job
          if (held_prev_q[c] && fault_busy_q[c]) assert (lease_held[c]);
        end
        // with another channel waiting the lease ends after LEASE_TIMEOUT quiet cycles
        if (timeout_due_q) assert ((lease_held & held_prev_q) == '0);
      end

      // induction invariants
      if (lease_valid) begin
        assert (32'(lease_owner) < NUM_CHANNELS);
        assert (lease_idle == ((quiet >= lease_timeout) ? '0 : lease_timeout - quiet));
        if (tag_valid) assert (tag_channel == lease_owner);
      end
      assert (32'(tag_channel) < NUM_CHANNELS);
    end
  end

  // ENGINE GRANTS
  always_comb begin
    if (checks_on) begin
      for (int e = 0; e < ENGINES; e++) begin
        assert (engine_state[e] != 2'd3);
        if (engine_state[e] != 2'd0) assert (32'(engine_owner[e]) < NUM_CHANNELS);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        assert (2'(engine_owned[0][c]) + 2'(engine_owned[1][c]) + 2'(engine_owned[2][c]) <= 2'd1);
        if (engine_owned[0][c]) assert (job[c].kind == JOB_CAPTURE);
        if (engine_owned[1][c]) assert (job[c].kind == JOB_ALIGN);
        if (engine_owned[2][c]) assert (job[c].kind inside {JOB_SOLVE, JOB_LMS, JOB_EP});
      end
    end
  end

endmodule

bind hdp_seq seq_props #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .push(cmd.push),
    .push_cmd(cmd.cmd),
    .full(cmd.full),
    .dispatch(dispatch),
    .dispatch_cmd(dispatch_cmd),
    .queue_count(cmd.queue_count),
    .entry(u_queue.entry_q),
    .slot_busy({reject_busy_q, ~slot_free}),
    .record_valid(record_valid),
    .record_taken(record_taken),
    .record(record),
    .compl_pushed(cmd.compl_pushed),
    .compl_pop(cmd.compl_pop),
    .compl_valid(cmd.compl_valid),
    .compl_count(cmd.compl_count),
    .fifo_wr_ptr(u_compl.u_fifo.wr_ptr_q),
    .fifo_rd_ptr(u_compl.u_fifo.rd_ptr_q),
    .fifo_stored(u_compl.u_fifo.stored_q),
    .fifo_head_valid(u_compl.u_fifo.head_valid_q),
    .lease_held(lease_held),
    .capture_valid(capture_valid),
    .lease_request(lease_request),
    .lease_capture(lease_capture),
    .lease_release(lease_release),
    .clear(clear),
    .fault(fault),
    .owned_any(owned_any),
    .buffer_active(buffer_queued | buffer_running),
    .lease_valid(u_lease.lease_valid_q),
    .lease_owner(u_lease.owner_q),
    .lease_idle(u_lease.idle_count_q),
    .lease_timeout(cfg.glob.lease_timeout),
    .tag_valid(u_lease.tag_valid_q),
    .tag_channel(u_lease.tag_channel_q),
    .engine_state({u_solve_grant.state_q, u_align_grant.state_q, u_cap_grant.state_q}),
    .engine_owner({u_solve_grant.owner_q, u_align_grant.owner_q, u_cap_grant.owner_q}),
    .engine_owned(engine_owned),
    .job(job),
    .job_req({solve_job.req, align_job.req, cap_job.req}),
    .job_ready({solve_job.ready, align_job.ready, cap_job.ready}),
    .engine_job({solve_job.job, align_job.job, cap_job.job})
);
