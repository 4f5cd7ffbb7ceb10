// Assertions on the sequencer queue, slots, lease and engine handshakes.
module hdp_seq_chk
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CROSS_TERMS = 2,
    localparam int unsigned ENGINES = 3,
    localparam int unsigned SLOTS = NUM_CHANNELS + 1
) (
    input logic clk,
    input logic rst_n,

    input logic           push,
    input logic           full,
    input logic     [4:0] queue_count,
    input logic           dispatch,
    input logic     [3:0] dispatch_channel,
    input logic           dispatch_refused,
    input hdp_cmd_t       queue_entry     [CMD_QUEUE_DEPTH],
    input logic     [3:0] dispatch_index,

    input hdp_cmd_t dispatch_cmd,

    input logic       [       SLOTS-1:0] record_valid,
    input logic       [       SLOTS-1:0] record_taken,
    input hdp_compl_t [       SLOTS-1:0] record,
    input logic       [NUM_CHANNELS-1:0] slot_free,
    input logic                          reject_busy,
    input logic                          compl_pop,
    input logic                          compl_valid,
    input logic       [             4:0] compl_count,
    input logic                          compl_pushed,

    input logic [NUM_CHANNELS-1:0]                   lease_held,
    input logic [NUM_CHANNELS-1:0]                   capture_valid,
    input logic [NUM_CHANNELS-1:0]                   lease_request,
    input logic [NUM_CHANNELS-1:0]                   lease_capture,
    input logic [NUM_CHANNELS-1:0]                   lease_release,
    input logic [NUM_CHANNELS-1:0]                   fault,
    input logic [NUM_CHANNELS-1:0]                   buffer_active,
    input logic [            31:0]                   lease_timeout,
    input logic [NUM_CHANNELS-1:0]                   commit_armed,
    input logic [     ENGINES-1:0][NUM_CHANNELS-1:0] engine_owned,
    input logic [NUM_CHANNELS-1:0]                   arm,
    input logic [NUM_CHANNELS-1:0]                   armed,
    input logic [NUM_CHANNELS-1:0]                   clear,
    input logic [NUM_CHANNELS-1:0]                   plim_trip,

    input hdp_chan_status_t [NUM_CHANNELS-1:0] status,
    input logic             [NUM_CHANNELS-1:0] poly_staged,
    input logic             [NUM_CHANNELS-1:0] lut_staged,

    input logic     [ENGINES-1:0] job_req,
    input logic     [ENGINES-1:0] job_ready,
    input hdp_job_t [ENGINES-1:0] job,

    input hdp_opcode_e                      push_opcode,
    input logic         [CMD_CHANNEL_W-1:0] push_channel,
    input hdp_pairing_t [ NUM_CHANNELS-1:0] pairing,
    input logic         [ NUM_CHANNELS-1:0] solve_pending,

    input logic [NUM_CHANNELS-1:0] wide,
    input logic [NUM_CHANNELS-1:0] odd_refused,
    input logic [NUM_CHANNELS-1:0] mode_change,
    input logic [NUM_CHANNELS-1:0] chan_idle,
    input logic [NUM_CHANNELS-1:0] tag_issued
);

  localparam int unsigned ENGINE_SOLVE = 2;
  localparam int unsigned MU_EXPONENT_MIN = LMS_MU_EXP_MIN;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COMMAND QUEUE
  a_queue_no_overflow :
  assert property (push |-> !full);
  a_queue_no_underflow :
  assert property (dispatch |-> queue_count != '0);
  a_queue_count :
  assert property (##1 queue_count == $past(
      queue_count
  ) + 5'($past(
      push && !full
  )) - 5'($past(
      dispatch
  )));
  a_queue_bound :
  assert property (queue_count <= 5'(CMD_QUEUE_DEPTH));

  // A command leaves the queue ahead of every younger command of its channel.
  for (genvar k = 0; k < CMD_QUEUE_DEPTH - 1; k++) begin : g_order
    a_channel_order :
    assert property (dispatch && k < 32'(dispatch_index) && 5'(k) < queue_count |->
                     queue_entry[k].channel != dispatch_channel);
  end

  // COMPLETIONS
  a_compl_no_overflow :
  assert property (compl_pushed |-> compl_count < 5'(COMPL_FIFO_DEPTH));
  a_compl_no_underflow :
  assert property (compl_pop |-> compl_valid);
  a_compl_bound :
  assert property (compl_count <= 5'(COMPL_FIFO_DEPTH));

  // One record for every dispatched command: a slot is loaded only when free, stays busy until
  // its record is written, and that record is the one of the command it was loaded with.
  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] loading;
  logic [SLOTS-1:0] outstanding_q;
  hdp_cmd_t [SLOTS-1:0] loaded_q;

  assign slot_busy = {reject_busy, ~slot_free};

  for (genvar s = 0; s < SLOTS; s++) begin : g_record
    if (s < NUM_CHANNELS) begin : g_channel
      assign loading[s] = dispatch && !dispatch_refused && dispatch_channel == 4'(s);
    end else begin : g_reject
      assign loading[s] = dispatch && dispatch_refused;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) outstanding_q[s] <= 1'b0;
      else if (loading[s]) outstanding_q[s] <= 1'b1;
      else if (record_taken[s]) outstanding_q[s] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (loading[s]) loaded_q[s] <= dispatch_cmd;
    end

    a_load_free :
    assert property (loading[s] |-> !slot_busy[s]);
    a_busy_outstanding :
    assert property (slot_busy[s] == outstanding_q[s]);
    a_record_held :
    assert property (record_valid[s] && !record_taken[s] |=> record_valid[s]);
    a_taken_valid :
    assert property (record_taken[s] |-> record_valid[s] && outstanding_q[s]);
    a_record_of_command :
    assert property (record_taken[s] |->
                     record[s].tag == loaded_q[s].tag && record[s].opcode == loaded_q[s].opcode &&
                     record[s].channel == loaded_q[s].channel[CHANNEL_W-1:0]);
  end

  // LEASE
  a_one_lease_owner :
  assert property ($onehot0(lease_held));
  a_capture_of_holder :
  assert property (lease_held != '0 |-> (capture_valid & ~lease_held) == '0);

  // quiet counts the cycles the holder has kept the lease with no buffer command queued or running,
  // up to the cycle before. A LEASE_TIMEOUT written during such a run leaves the count unchecked
  // until the run ends, because the lease counts from the value it loaded.
  logic [NUM_CHANNELS-1:0] owned_any;
  logic [NUM_CHANNELS-1:0] held_prev_q;
  logic [31:0] run_q;
  logic [31:0] quiet;
  logic [31:0] lease_timeout_q;
  logic timeout_moved_q;
  logic timeout_steady;
  logic owner_quiet;
  logic others_waiting;
  logic timeout_due;
  logic [NUM_CHANNELS-1:0] end_event;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_owned
    assign owned_any[c] = engine_owned[0][c] || engine_owned[1][c] || engine_owned[2][c];
  end

  assign quiet = (lease_held == held_prev_q) ? run_q : '0;
  assign owner_quiet = (lease_held != '0) && ((lease_held & buffer_active) == '0);
  assign others_waiting = |(lease_request & ~lease_held);
  assign timeout_steady = !timeout_moved_q && (lease_timeout == lease_timeout_q);
  assign timeout_due = owner_quiet && others_waiting && timeout_steady && (quiet >= lease_timeout);
  assign end_event = lease_release | (lease_request & lease_capture) | clear | (fault & ~owned_any) |
      {NUM_CHANNELS{owner_quiet && others_waiting && (quiet >= lease_timeout || !timeout_steady)}};

  always_ff @(posedge clk) begin
    held_prev_q <= lease_held;
    lease_timeout_q <= lease_timeout;
    if (!rst_n || !owner_quiet) begin
      run_q <= '0;
      timeout_moved_q <= 1'b0;
    end else begin
      if (lease_held != held_prev_q) run_q <= 32'd1;
      else if (run_q != '1) run_q <= run_q + 1'b1;
      if (lease_held != held_prev_q) timeout_moved_q <= (lease_timeout != lease_timeout_q);
      else if (lease_timeout != lease_timeout_q) timeout_moved_q <= 1'b1;
    end
  end

  // A lease ends only on the events the specification lists, and a channel in FAULT keeps it while
  // an engine still holds its job.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lease_end
    a_lease_end_event :
    assert property (lease_held[c] && !end_event[c] |=> lease_held[c]);
    a_fault_keeps_lease :
    assert property (lease_held[c] && fault[c] && owned_any[c] |=> lease_held[c]);
  end

  a_lease_timeout :
  assert property (timeout_due |=> (lease_held & $past(lease_held)) == '0);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    a_job_by_owner :
    assert property (job_req[e] && job_ready[e] |->
                     (lease_held & NUM_CHANNELS'(1 << job[e].channel)) != '0);
    a_req_held :
    assert property (job_req[e] && !job_ready[e] |=> job_req[e] && $stable(job[e]));
    a_one_owner :
    assert property ($onehot0(engine_owned[e]));
  end

  // COMMITS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_commit
    a_no_write_while_armed :
    assert property (!(engine_owned[ENGINE_SOLVE][c] && commit_armed[c]));
    a_arm_idle :
    assert property (arm[c] |-> !armed[c]);
    // a CLEAR never releases a trip that rises in its own cycle
    a_no_clear_on_trip :
    assert property (##1 clear[c] |-> !(plim_trip[c] && !$past(plim_trip[c])));
  end

  // COMMIT AND ROLLBACK STATE
  // Shadow state of each stage: 0 empty, 1 staged, 2 previous. A commit is pending from its last
  // flip until the first EP measured on it, its rollback or CLEAR.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_bank
    logic [1:0] shadow_poly;
    logic [1:0] shadow_lut;
    logic [1:0] unverified_shadow;
    logic unverified;
    hdp_stage_e unverified_stage;
    logic rollback;
    logic swap_lut;
    logic swap_poly;
    hdp_versions_t versions;
    logic commit_applied;
    logic rollback_applied;
    logic start_rollback;
    logic verified;
    logic clearing;
    logic arming;
    logic pending_q;
    hdp_versions_t replaced_q;

    assign shadow_poly = hdp_seq.g_slot[c].u_slot.shadow_poly_q;
    assign shadow_lut = hdp_seq.g_slot[c].u_slot.shadow_lut_q;
    assign unverified = hdp_seq.g_slot[c].u_slot.unverified_q;
    assign unverified_stage = hdp_seq.g_slot[c].u_slot.unverified_stage_q;
    assign rollback = hdp_seq.g_slot[c].u_slot.rollback_q;
    assign swap_lut = hdp_seq.g_slot[c].u_slot.swap_lut_q;
    assign swap_poly = hdp_seq.g_slot[c].u_slot.swap_poly_q;
    assign versions = hdp_seq.g_slot[c].u_slot.versions_q;
    assign commit_applied = hdp_seq.g_slot[c].u_slot.commit_applied;
    assign rollback_applied = hdp_seq.g_slot[c].u_slot.rollback_applied;
    assign start_rollback = hdp_seq.g_slot[c].u_slot.start_rollback;
    assign verified = hdp_seq.g_slot[c].u_slot.verified;
    assign clearing = hdp_seq.g_slot[c].u_slot.resetting;
    assign arming = commit_armed[c];
    assign unverified_shadow = (unverified_stage == STAGE_LUT) ? shadow_lut : shadow_poly;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q <= 1'b0;
      end else begin
        if (commit_applied) begin
          pending_q  <= 1'b1;
          replaced_q <= versions;
        end
        if (verified || rollback_applied || clearing) pending_q <= 1'b0;
      end
    end

    // The previous cycle is kept in registers, because $past inside a generate loop gave false
    // failures under Verilator.
    logic commit_done_q;
    logic rollback_done_q;
    logic swap_lut_q;
    logic swap_poly_q;
    hdp_versions_t versions_q;
    hdp_versions_t replaced_prev_q;

    always_ff @(posedge clk) begin
      commit_done_q <= commit_applied && rst_n;
      rollback_done_q <= rollback_applied && rst_n;
      swap_lut_q <= swap_lut;
      swap_poly_q <= swap_poly;
      versions_q <= versions;
      replaced_prev_q <= replaced_q;
    end

    a_shadow_legal :
    assert property (shadow_poly != 2'd3 && shadow_lut != 2'd3);
    a_pending_unverified :
    assert property (pending_q == unverified);
    a_unverified_previous :
    assert property (unverified |-> unverified_shadow == 2'd2 && shadow_poly != 2'd1 &&
                     shadow_lut != 2'd1);
    a_commit_swaps_staged :
    assert property (arming && !rollback |-> swap_lut != swap_poly &&
                     (!swap_lut || shadow_lut == 2'd1) && (!swap_poly || shadow_poly == 2'd1));
    a_commit_result :
    assert property (commit_done_q |-> unverified && (!swap_poly_q || shadow_poly == 2'd2) &&
                     (!swap_lut_q || shadow_lut == 2'd2) &&
                     versions.poly == versions_q.poly + 8'(swap_poly_q) &&
                     versions.lut == versions_q.lut + 8'(swap_lut_q));
    a_rollback_after_commit :
    assert property (start_rollback |-> pending_q);
    a_rollback_swaps_unverified :
    assert property (arming && rollback |-> pending_q &&
                     swap_lut == (unverified_stage == STAGE_LUT) &&
                     swap_poly == (unverified_stage == STAGE_POLY));
    a_rollback_result :
    assert property (rollback_done_q |-> !unverified && (!swap_poly_q || shadow_poly == 2'd0) &&
                     (!swap_lut_q || shadow_lut == 2'd0) && versions == replaced_prev_q);
  end

  // CANDIDATES AND SOLVER JOBS
  a_lms_exponent :
  assert property (job_req[ENGINE_SOLVE] && job[ENGINE_SOLVE].kind == JOB_LMS |->
                   32'(job[ENGINE_SOLVE].exponent) inside {[MU_EXPONENT_MIN : LMS_MU_EXP_MAX]});

  // A job may start in FAULT, because a request is never withdrawn once raised.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_stage
    logic solver_start;
    hdp_chan_state_e state;

    assign solver_start = job_req[ENGINE_SOLVE] && job_ready[ENGINE_SOLVE] &&
        job[ENGINE_SOLVE].channel == CHANNEL_W'(c);
    assign state = status[c].state;

    a_one_candidate :
    assert property (!(poly_staged[c] && lut_staged[c]));
    a_lms_allowed :
    assert property (solver_start && job[ENGINE_SOLVE].kind == JOB_LMS |->
                     !poly_staged[c] && (state inside {CH_TABLE, CH_TRACKING, CH_FAULT} ||
                                         (state == CH_POLY && status[c].converged)));
    a_solve_allowed :
    assert property (solver_start && job[ENGINE_SOLVE].kind == JOB_SOLVE |->
                     !lut_staged[c] && state inside {CH_IDLE, CH_POLY, CH_FAULT});
  end

  // PAIRING LOCK
  // A SOLVE is pending from its push until its record is written, and the job carries the pairing
  // the channel had then, with the terms the build lacks cleared.
  localparam int TERMS = int'(CROSS_TERMS);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pairing
    logic [4:0] solves_q;  // pushed and not yet written
    logic solve_pushed;
    logic solve_written;
    hdp_pairing_t pushed_q;
    hdp_pairing_t pushed_built;

    assign solve_pushed = push && !full && push_opcode == OP_SOLVE &&
        push_channel == CMD_CHANNEL_W'(c);
    // A SOLVE refused at dispatch (odd lane of a wide pair) is no longer pending once it leaves the
    // queue.
    assign solve_written = (record_taken[c] && record[c].opcode == OP_SOLVE) ||
        (dispatch && dispatch_refused && dispatch_cmd.opcode == OP_SOLVE &&
         dispatch_channel == 4'(c));

    logic pending_q;  // no $past in a generate loop, as in g_bank
    hdp_pairing_t pairing_q;

    always_ff @(posedge clk) begin
      if (!rst_n) solves_q <= '0;
      else solves_q <= solves_q + 5'(solve_pushed) - 5'(solve_written);
      if (solve_pushed) pushed_q <= pairing[c];
      pending_q <= solve_pending[c] && rst_n;
      pairing_q <= pairing[c];
    end

    always_comb begin
      pushed_built = PAIRING_NONE;
      for (int term = 0; term < TERMS; term++) pushed_built[term] = pushed_q[term];
    end

    a_solve_pending :
    assert property (solve_pending[c] == (solves_q != '0));
    // The odd lane of a wide pair shows the even lane's pairing and refuses its own SOLVEs.
    a_pairing_locked :
    assert property (pending_q && !odd_refused[c] |-> pairing[c] == pairing_q);
    a_solve_pairing :
    assert property (job_req[ENGINE_SOLVE] && job[ENGINE_SOLVE].kind == JOB_SOLVE &&
                     job[ENGINE_SOLVE].channel == CHANNEL_W'(c) |->
                     job[ENGINE_SOLVE].pairing == pushed_built);
  end

  // WIDE PAIRS
  // The mode of a pair changes only after a change accepted with both channels idle, and the odd
  // lane of a wide pair never holds a command. A wide pair's lanes tag within one cycle of each
  // other, the odd lane first.
  logic [NUM_CHANNELS-1:0] mode_change_q;
  logic [NUM_CHANNELS-1:0] wide_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the odd lanes look back
  logic [NUM_CHANNELS-1:0] tag_issued_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    mode_change_q <= mode_change & {NUM_CHANNELS{rst_n}};
    wide_q <= wide;
    tag_issued_q <= tag_issued & {NUM_CHANNELS{rst_n}};
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_wide
    a_mode_change_idle :
    assert property (mode_change[c] |-> chan_idle[c]);
    a_mode_after_change :
    assert property (##1 wide[c] != wide_q[c] |-> mode_change_q[c]);
    a_odd_lane_free :
    assert property (odd_refused[c] |-> slot_free[c] && !commit_armed[c]);

    if (c % 2 == 1) begin : g_odd
      a_even_follows_odd :
      assert property (wide[c] && tag_issued[c] && !tag_issued[c-1] |=> tag_issued[c-1]);
      a_even_after_odd :
      assert property (wide[c] && tag_issued[c-1] && !tag_issued[c] |-> tag_issued_q[c]);
    end
  end

endmodule

bind hdp_seq hdp_seq_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .CROSS_TERMS (CROSS_TERMS)
) u_hdp_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(cmd.push),
    .full(cmd.full),
    .queue_count(cmd.queue_count),
    .dispatch(dispatch),
    .dispatch_channel(dispatch_cmd.channel),
    .dispatch_refused(dispatch_refused),
    .queue_entry(u_queue.entry_q),
    .dispatch_index(u_queue.pick),
    .dispatch_cmd(dispatch_cmd),
    .record_valid(record_valid),
    .record_taken(record_taken),
    .record(record),
    .slot_free(slot_free),
    .reject_busy(reject_busy_q),
    .compl_pop(cmd.compl_pop),
    .compl_valid(cmd.compl_valid),
    .compl_count(cmd.compl_count),
    .compl_pushed(cmd.compl_pushed),
    .lease_held(lease_held),
    .capture_valid(capture_valid),
    .lease_request(lease_request),
    .lease_capture(lease_capture),
    .lease_release(lease_release),
    .fault(fault),
    .buffer_active(buffer_queued | buffer_running),
    .lease_timeout(cfg.glob.lease_timeout),
    .commit_armed(cmd.commit_armed),
    .engine_owned(engine_owned),
    .arm(bank.arm),
    .armed(bank.armed),
    .clear(bank.clear),
    .plim_trip(plim_trip),
    .status(cmd.status),
    .poly_staged(cmd.poly_staged),
    .lut_staged(cmd.lut_staged),
    .job_req({solve_job.req, align_job.req, cap_job.req}),
    .job_ready({solve_job.ready, align_job.ready, cap_job.ready}),
    .job({solve_job.job, align_job.job, cap_job.job}),
    .push_opcode(cmd.cmd.opcode),
    .push_channel(cmd.cmd.channel),
    .pairing(pairing),
    .solve_pending(cmd.solve_pending),
    .wide(cfg.wide),
    .odd_refused(odd_refused),
    .mode_change(mode_change),
    .chan_idle(cmd.chan_idle),
    .tag_issued(bank.tag_issued)
);
