// Assertions on the sequencer queue, slots, lease and engine handshakes.
module hdp_seq_chk
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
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

    input logic [NUM_CHANNELS-1:0] lease_held,
    input logic [NUM_CHANNELS-1:0] commit_armed,
    input logic [ENGINES-1:0][NUM_CHANNELS-1:0] engine_owned,
    input logic [NUM_CHANNELS-1:0] arm,
    input logic [NUM_CHANNELS-1:0] armed,
    input logic [NUM_CHANNELS-1:0] clear,
    input logic [NUM_CHANNELS-1:0] plim_trip,

    input hdp_chan_status_t [NUM_CHANNELS-1:0] status,
    input logic             [NUM_CHANNELS-1:0] poly_staged,
    input logic             [NUM_CHANNELS-1:0] lut_staged,

    input logic     [ENGINES-1:0] job_req,
    input logic     [ENGINES-1:0] job_ready,
    input hdp_job_t [ENGINES-1:0] job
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
      assign loading[s] = dispatch && dispatch_channel == 4'(s);
    end else begin : g_reject
      assign loading[s] = dispatch && dispatch_channel >= 4'(NUM_CHANNELS);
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
    assert property (clear[c] |-> !(plim_trip[c] && !$past(plim_trip[c])));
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

endmodule

bind hdp_seq hdp_seq_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_hdp_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(cmd.push),
    .full(cmd.full),
    .queue_count(cmd.queue_count),
    .dispatch(dispatch),
    .dispatch_channel(dispatch_cmd.channel),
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
    .job({solve_job.job, align_job.job, cap_job.job})
);
