// Sequencer with engines and sample path that answer within bounds, for the progress proof.
module seq_progress_wrap
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned READY_MAX = 2,  // cycles from req to ready
    parameter int unsigned DONE_MAX = 6,  // cycles from acceptance to done
    parameter int unsigned TAG_MAX = 4,  // cycles from arm to tag_issued
    parameter int unsigned FLIP_MAX = 4,  // cycles from tag_issued to the swaps
    parameter int unsigned POP_MAX = 2,  // cycles a record waits at the FIFO head
    parameter int unsigned WAIT_MAX = 4,  // largest WAIT_TIMEOUT
    parameter int unsigned LEASE_MAX = 4,  // largest LEASE_TIMEOUT
    parameter int unsigned COVER_AGE = 24,  // age of the record that the cover task must reach
    parameter bit BUFFER_RULE = 1'b1,  // firmware keeps buffer commands to one channel at a time
    parameter int unsigned STARVE_WAIT = 30,  // lease wait that the cover without the rule reaches
    localparam int unsigned ENGINES = 3,
    // largest slot age on the IDLE cycle after a command, as derived in seq_progress_inv
    localparam int unsigned LEASE_LAST = (CHANNELS > 1) ? LEASE_MAX : 0,
    localparam int unsigned DONE_LAST = (CHANNELS + 1) * (POP_MAX + 1),
    localparam int unsigned AGE_MAX = 2 + LEASE_LAST + 3 * (READY_MAX + DONE_MAX + 3) + 1 +
        (TAG_MAX + 1) + (FLIP_MAX + 1) + DONE_LAST + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                            push,
    input logic        [        TAG_W-1:0] push_tag,
    input hdp_opcode_e                     push_opcode,
    input logic        [CMD_CHANNEL_W-1:0] push_channel,
    input logic        [    CMD_ARG_W-1:0] push_arg,
    input logic        [             31:0] push_param,
    input logic                            compl_pop,
    input logic                            track,

    input logic [CHANNELS-1:0] plim_trip,
    input logic [        31:0] wait_timeout,
    input logic [        31:0] lease_timeout,

    input logic        [ENGINES-1:0] job_ready,
    input logic        [ENGINES-1:0] job_done,
    input hdp_status_e [ENGINES-1:0] job_status,
    input logic        [   FP_W-1:0] solve_ep,
    input logic                      solve_ep_rose,
    input logic                      solve_ep_close,

    input logic [CHANNELS-1:0]                     tag_issued,
    input logic [CHANNELS-1:0][SAMPLE_INDEX_W-1:0] sample_index,
    input logic [CHANNELS-1:0]                     lut_swapped,
    input logic [CHANNELS-1:0]                     poly_swapped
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

  // RESET AND SETTINGS
  // The timeouts are taken in reset and held, as firmware sets them before it pushes.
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
    if (!in_reset) assume (rst_n);
    assume (wait_timeout <= WAIT_MAX);
    assume (lease_timeout <= LEASE_MAX);
  end

  // The other fields are zero, so that fields added to the structures later need no change here.
  hdp_glob_cfg_t glob;
  hdp_cmd_t pushed;

  always_comb begin
    glob = '0;
    glob.wait_timeout = wait_timeout_q;
    glob.lease_timeout = lease_timeout_q;
    pushed = '0;
    pushed.tag = push_tag;
    pushed.opcode = push_opcode;
    pushed.channel = push_channel;
    pushed.arg = push_arg;
    pushed.param = push_param;
  end

  assign cfg.glob = glob;
  assign cfg.chan = '0;
  assign cmd.push = push;
  assign cmd.cmd = pushed;
  assign cmd.compl_pop = compl_pop;

  assign bank.armed = '0;
  assign bank.tag_issued = tag_issued;
  assign bank.sample_index = sample_index;
  assign bank.lut_swapped = lut_swapped;
  assign bank.poly_swapped = poly_swapped;
  assign bank.lut_active = '0;
  assign bank.poly_active = '0;

  // ENGINES
  // Each engine accepts a request within READY_MAX cycles and answers an accepted job within
  // DONE_MAX cycles, with one done per job and any status.
  logic [ENGINES-1:0] req;
  logic [ENGINES-1:0] running_q;
  logic [ENGINES-1:0][7:0] ready_wait_q;
  logic [ENGINES-1:0][7:0] done_wait_q;

  assign req = {solve_job.req, align_job.req, cap_job.req};

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (!rst_n) begin
        running_q[engine] <= 1'b0;
        ready_wait_q[engine] <= '0;
        done_wait_q[engine] <= '0;
      end else begin
        ready_wait_q[engine] <= (req[engine] && !job_ready[engine]) ? ready_wait_q[engine] + 1'b1 : '0;
        if (job_done[engine]) running_q[engine] <= 1'b0;
        if (req[engine] && job_ready[engine]) running_q[engine] <= 1'b1;
        done_wait_q[engine] <= (running_q[engine] && !job_done[engine]) ? done_wait_q[engine] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (rst_n) begin
        assume (!job_ready[engine] || req[engine]);
        assume (!job_ready[engine] || !running_q[engine]);
        assume (!job_done[engine] || running_q[engine]);
        assume (ready_wait_q[engine] < READY_MAX || job_ready[engine] || !req[engine]);
        assume (done_wait_q[engine] < DONE_MAX || job_done[engine] || !running_q[engine]);
      end
    end
  end

  assign cap_job.ready = job_ready[0];
  assign cap_job.done = job_done[0];
  assign cap_job.status = job_status[0];
  assign cap_job.ep = '0;
  assign cap_job.ep_rose = 1'b0;
  assign cap_job.ep_close = 1'b0;
  assign cap_job.busy = running_q[0];
  assign align_job.ready = job_ready[1];
  assign align_job.done = job_done[1];
  assign align_job.status = job_status[1];
  assign align_job.ep = '0;
  assign align_job.ep_rose = 1'b0;
  assign align_job.ep_close = 1'b0;
  assign align_job.busy = running_q[1];
  assign solve_job.ready = job_ready[2];
  assign solve_job.done = job_done[2];
  assign solve_job.status = job_status[2];
  assign solve_job.ep = solve_ep;
  assign solve_job.ep_rose = solve_ep_rose;
  assign solve_job.ep_close = solve_ep_close;
  assign solve_job.busy = running_q[2];

  // SAMPLE PATH
  // The tag of an armed commit or rollback comes within TAG_MAX cycles, only while it is armed, and
  // both swaps follow within FLIP_MAX cycles of the tag. A swap never comes with its own tag or
  // before it, because the tagged sample takes the pipeline latency to reach the tables.
  logic [CHANNELS-1:0] armed_q;
  logic [CHANNELS-1:0] flipping_q;
  logic [CHANNELS-1:0][7:0] tag_wait_q;
  logic [CHANNELS-1:0][7:0] flip_wait_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (!rst_n) begin
        armed_q[c] <= 1'b0;
        flipping_q[c] <= 1'b0;
        tag_wait_q[c] <= '0;
        flip_wait_q[c] <= '0;
      end else begin
        if (bank.arm[c]) armed_q[c] <= 1'b1;
        if (tag_issued[c] || bank.disarm[c]) armed_q[c] <= 1'b0;
        if (lut_swapped[c] && poly_swapped[c]) flipping_q[c] <= 1'b0;
        if (tag_issued[c]) flipping_q[c] <= 1'b1;
        tag_wait_q[c] <= (armed_q[c] && !tag_issued[c]) ? tag_wait_q[c] + 1'b1 : '0;
        flip_wait_q[c] <= (flipping_q[c] && !(lut_swapped[c] && poly_swapped[c])) ? flip_wait_q[c] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (rst_n) begin
        assume (!tag_issued[c] || armed_q[c]);
        assume (!(lut_swapped[c] || poly_swapped[c]) || flipping_q[c]);
        assume (tag_wait_q[c] < TAG_MAX || tag_issued[c] || !armed_q[c]);
        assume (flip_wait_q[c] < FLIP_MAX || (lut_swapped[c] && poly_swapped[c]) || !flipping_q[c]);
      end
    end
  end

  // BUFFER COMMANDS
  // Firmware pushes a buffer command (CAPTURE, ALIGN, SOLVE, LMS, VERIFY) only while no other
  // channel has one queued or running. The lease owner keeps the lease for as long as it has one,
  // so without this rule a channel can wait for the buffer without end.
  logic push_buffer;
  logic [CHANNELS-1:0] buffer_active;
  logic [CHANNELS-1:0] others_active;

  assign push_buffer = push_opcode inside {OP_CAPTURE, OP_ALIGN, OP_SOLVE, OP_LMS, OP_VERIFY} &&
      push_channel < CMD_CHANNEL_W'(CHANNELS);
  assign buffer_active = u_seq.buffer_queued | u_seq.buffer_running;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_others
    assign others_active[c] = |(buffer_active & ~(CHANNELS'(1) << c));
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (BUFFER_RULE && rst_n && push && push_buffer && push_channel == CMD_CHANNEL_W'(c)) begin
        assume (!others_active[c]);
      end
    end
  end

  // COMPLETION READER
  logic [7:0] pop_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pop_wait_q <= '0;
    else pop_wait_q <= (cmd.compl_valid && !compl_pop) ? pop_wait_q + 1'b1 : '0;
  end

  always_comb begin
    if (rst_n) assume (pop_wait_q < POP_MAX || compl_pop || !cmd.compl_valid);
  end

  // TRACKED COMMAND
  // One accepted push, chosen freely, is followed until its record reaches the head of the
  // completion FIFO, so that the cover shows commands completing under these bounds. Its tag is
  // used by no other command while it is followed.
  logic accepted;
  logic tracking_q;
  logic tracked_done_q;
  logic [TAG_W-1:0] tracked_tag_q;
  logic [15:0] age_q;
  logic tracked_record;

  assign accepted = push && !cmd.full;
  assign tracked_record = tracking_q && cmd.compl_valid && cmd.compl.tag == tracked_tag_q;

  always_comb begin
    if (rst_n && tracking_q) assume (!push || push_tag != tracked_tag_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      tracked_done_q <= 1'b0;
      tracked_tag_q <= '0;
      age_q <= '0;
    end else if (tracking_q) begin
      age_q <= age_q + 1'b1;
      if (tracked_record) begin
        tracking_q <= 1'b0;
        tracked_done_q <= 1'b1;
      end
    end else if (accepted && track && !tracked_done_q) begin
      tracking_q <= 1'b1;
      tracked_tag_q <= push_tag;
      age_q <= '0;
    end
  end

  // SLOT AGES
  logic [CHANNELS-1:0][ 2:0] slot_phase;
  logic [CHANNELS-1:0][ 2:0] slot_job_kind;
  logic [CHANNELS-1:0][15:0] slot_age;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_age
    assign slot_phase[c] = u_seq.g_slot[c].u_slot.phase_q;
    assign slot_job_kind[c] = u_seq.g_slot[c].u_slot.job_q.kind;

    seq_progress_slot #(
        .BOUND(AGE_MAX + 1)
    ) u_age (
        .clk  (clk),
        .rst_n(rst_n),
        .phase(slot_phase[c]),
        .age  (slot_age[c])
    );
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (rst_n && !in_reset) cover (tracked_record && age_q >= 16'(COVER_AGE));
  end

  // With several channels, the last channel waits for the lease until the timeout of an idle owner
  // hands it over.
  if (CHANNELS > 1) begin : g_channels_cover
    localparam int unsigned LAST = CHANNELS - 1;
    logic [7:0] lease_wait_q;
    logic handed_over;

    always_ff @(posedge clk) begin
      if (!rst_n || slot_phase[LAST] != 3'd2) lease_wait_q <= '0;
      else lease_wait_q <= lease_wait_q + 1'b1;
    end

    assign handed_over = u_seq.u_lease.lease_valid_q && u_seq.u_lease.owner_q != LAST &&
        u_seq.u_lease.timed_out && u_seq.lease_grant[LAST];

    always_ff @(posedge clk) begin
      if (rst_n && !in_reset && BUFFER_RULE) begin
        cover (handed_over && lease_wait_q != '0);
        cover (tracked_record && age_q >= 16'(COVER_AGE) && cmd.compl.channel == LAST);
      end
    end

    // Without the rule the owner keeps the lease while it has a buffer command queued or running,
    // as the specification has it, so the last channel waits for as long as channel 0 is fed.
    always_ff @(posedge clk) begin
      if (rst_n && !in_reset && !BUFFER_RULE) cover (lease_wait_q >= 8'(STARVE_WAIT));
    end
  end

endmodule

// Cycles a channel slot holds one command, from dispatch to the cycle its record is written.
module seq_progress_slot #(
    parameter int unsigned BOUND = 54
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 2:0] phase,
    output logic [15:0] age
);

  logic [15:0] age_q;

  assign age = age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || phase == '0) age_q <= '0;
    else age_q <= age_q + 1'b1;
  end

  always_comb begin
    if (rst_n) assert (age_q < 16'(BOUND));
  end

endmodule
