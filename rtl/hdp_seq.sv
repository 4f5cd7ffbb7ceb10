// Sequencer: command queue, channel slots, buffer lease, engine grants and completions.
module hdp_seq
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS  = 2,
    parameter int unsigned WIDE_MODE    = 0
) (
    input logic clk,
    input logic rst_n,

    hdp_cfg_if.unit cfg,
    hdp_cmd_if.seq  cmd,
    hdp_bank_if.seq bank,

    input logic [NUM_CHANNELS-1:0] plim_trip,

    hdp_job_if.seq cap_job,
    hdp_job_if.seq align_job,
    hdp_job_if.seq solve_job
);

  localparam int unsigned SLOTS = NUM_CHANNELS + 1;  // the last one refuses channel fields
  localparam int unsigned ENGINES = 3;
  localparam int unsigned ENGINE_CAPTURE = 0;
  localparam int unsigned ENGINE_ALIGN = 1;
  localparam int unsigned ENGINE_SOLVE = 2;
  localparam int unsigned WIDE = wide_built(WIDE_MODE, NUM_CHANNELS);

  // WIDE PAIRS
  logic [NUM_CHANNELS-1:0] even_wide;  // even lane of a wide pair
  logic [NUM_CHANNELS-1:0] odd_refused;  // odd lane of a wide pair, its commands are refused
  logic [NUM_CHANNELS-1:0] slot_tag_issued;
  logic [NUM_CHANNELS-1:0] slot_lut_swapped;
  logic [NUM_CHANNELS-1:0] slot_poly_swapped;
  logic [NUM_CHANNELS-1:0] mode_change;

  // QUEUE AND DISPATCH
  logic [NUM_CHANNELS-1:0] slot_free;
  logic [NUM_CHANNELS-1:0] field_free;
  logic reject_busy_q;
  logic [CMD_CHANNEL_W-1:0] reject_field_q;
  logic dispatch;
  logic dispatch_refused;
  hdp_cmd_t dispatch_cmd;
  logic [NUM_CHANNELS-1:0] buffer_queued;
  logic [NUM_CHANNELS-1:0] solve_queued;
  logic [NUM_CHANNELS-1:0] queued;

  // A refused channel field waits for the refusal slot instead of its channel slot.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_field_free
    assign field_free[c] = odd_refused[c] ? !reject_busy_q : slot_free[c];
  end

  always_comb begin
    dispatch_refused = (dispatch_cmd.channel >= CMD_CHANNEL_W'(NUM_CHANNELS));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (dispatch_cmd.channel == CMD_CHANNEL_W'(c) && odd_refused[c]) dispatch_refused = 1'b1;
    end
  end

  hdp_seq_queue #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(cmd.push),
      .push_cmd(cmd.cmd),
      .slot_free(field_free),
      .reject_free(!reject_busy_q),
      .dispatch(dispatch),
      .dispatch_cmd(dispatch_cmd),
      .count(cmd.queue_count),
      .full(cmd.full),
      .buffer_queued(buffer_queued),
      .solve_queued(solve_queued),
      .queued(queued)
  );

  // SLOT SIGNALS
  logic [SLOTS-1:0] record_valid;
  hdp_compl_t [SLOTS-1:0] record;
  logic [SLOTS-1:0] record_taken;

  logic [NUM_CHANNELS-1:0] lease_request;
  logic [NUM_CHANNELS-1:0] lease_capture;
  logic [NUM_CHANNELS-1:0] lease_release;
  logic [NUM_CHANNELS-1:0] lease_grant;
  logic [NUM_CHANNELS-1:0] lease_held;
  logic [NUM_CHANNELS-1:0] capture_valid;
  logic [NUM_CHANNELS-1:0] capture_aligned;
  hdp_versions_t capture_versions;
  logic [NUM_CHANNELS-1:0] capture_ok;
  logic [NUM_CHANNELS-1:0] capture_failed;
  logic [NUM_CHANNELS-1:0] align_ok;
  logic [NUM_CHANNELS-1:0] align_failed;
  logic [NUM_CHANNELS-1:0] buffer_running;
  logic [NUM_CHANNELS-1:0] clear;
  hdp_versions_t [NUM_CHANNELS-1:0] versions;

  logic [NUM_CHANNELS-1:0] job_request;
  hdp_job_t [NUM_CHANNELS-1:0] job;
  logic [NUM_CHANNELS-1:0] verify;
  logic [NUM_CHANNELS-1:0][FP_W-1:0] ep_base;
  logic [NUM_CHANNELS-1:0][FP_W-1:0] ep_prev;
  logic [NUM_CHANNELS-1:0] ep_prev_valid;
  logic [NUM_CHANNELS-1:0] fault;
  logic [ENGINES-1:0][NUM_CHANNELS-1:0] engine_request;
  logic [ENGINES-1:0][NUM_CHANNELS-1:0] engine_owned;
  logic [ENGINES-1:0][NUM_CHANNELS-1:0] engine_done;
  logic [NUM_CHANNELS-1:0] owned_any;
  logic [NUM_CHANNELS-1:0] solve_running;
  hdp_pairing_t [NUM_CHANNELS-1:0] pairing;

  // ENGINE OF EACH JOB
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_route
    assign engine_request[ENGINE_CAPTURE][c] = job_request[c] && job[c].kind == JOB_CAPTURE;
    assign engine_request[ENGINE_ALIGN][c] = job_request[c] && job[c].kind == JOB_ALIGN;
    assign engine_request[ENGINE_SOLVE][c] = job_request[c] &&
        (job[c].kind inside {JOB_SOLVE, JOB_LMS, JOB_EP, JOB_STATUS_EP});
    assign owned_any[c] = engine_owned[ENGINE_CAPTURE][c] || engine_owned[ENGINE_ALIGN][c] ||
        engine_owned[ENGINE_SOLVE][c];
  end

  // CHANNEL SLOTS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pairing
    assign pairing[c] = cfg.chan[c].pairing;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_slot
    logic job_done;
    hdp_status_e job_status;
    logic [FP_W-1:0] job_ep;
    logic job_ep_rose;
    logic job_ep_close;

    // Each slot waits on one engine at a time, so at most one done arrives. Only the solver
    // measures EP.
    assign job_done = engine_done[ENGINE_CAPTURE][c] || engine_done[ENGINE_ALIGN][c] ||
        engine_done[ENGINE_SOLVE][c];
    assign job_status = engine_done[ENGINE_CAPTURE][c] ? cap_job.status :
        engine_done[ENGINE_ALIGN][c] ? align_job.status : solve_job.status;
    assign job_ep = solve_job.ep;
    assign job_ep_rose = solve_job.ep_rose;
    assign job_ep_close = solve_job.ep_close;

    hdp_seq_slot #(
        .CHANNEL(c),
        .MEMORY_DEPTH(MEMORY_DEPTH),
        .CROSS_TERMS(CROSS_TERMS)
    ) u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .wait_timeout(cfg.glob.wait_timeout),
        .plim_trip(plim_trip[c]),
        .pairing(pairing[c]),
        .wide(even_wide[c]),
        .mode_change(mode_change[c]),
        .load(dispatch && !dispatch_refused && dispatch_cmd.channel == CMD_CHANNEL_W'(c)),
        .load_cmd(dispatch_cmd),
        .free(slot_free[c]),
        .arm(bank.arm[c]),
        .arm_at(bank.arm_at[c]),
        .arm_sample(bank.arm_sample[c]),
        .arm_lut(bank.arm_lut[c]),
        .arm_poly(bank.arm_poly[c]),
        .disarm(bank.disarm[c]),
        .clear(clear[c]),
        .tag_issued(slot_tag_issued[c]),
        .sample_index(bank.sample_index[c]),
        .lut_swapped(slot_lut_swapped[c]),
        .poly_swapped(slot_poly_swapped[c]),
        .lease_request(lease_request[c]),
        .lease_capture(lease_capture[c]),
        .lease_release(lease_release[c]),
        .lease_grant(lease_grant[c]),
        .lease_held(lease_held[c]),
        .capture_valid(capture_valid[c]),
        .capture_aligned(capture_aligned[c]),
        .capture_versions(capture_versions),
        .capture_ok(capture_ok[c]),
        .capture_failed(capture_failed[c]),
        .align_ok(align_ok[c]),
        .align_failed(align_failed[c]),
        .buffer_running(buffer_running[c]),
        .versions(versions[c]),
        .job_request(job_request[c]),
        .job(job[c]),
        .verify(verify[c]),
        .ep_base(ep_base[c]),
        .ep_prev(ep_prev[c]),
        .ep_prev_valid(ep_prev_valid[c]),
        .engine_owned(owned_any[c]),
        .job_done(job_done),
        .job_status(job_status),
        .job_ep(job_ep),
        .job_ep_rose(job_ep_rose),
        .job_ep_close(job_ep_close),
        .fault(fault[c]),
        .record_valid(record_valid[c]),
        .record(record[c]),
        .record_taken(record_taken[c]),
        .snapshot(cmd.snapshot[c]),
        .status(cmd.status[c]),
        .poly_staged(cmd.poly_staged[c]),
        .lut_staged(cmd.lut_staged[c]),
        .commit_armed(cmd.commit_armed[c]),
        .solve_running(solve_running[c])
    );
  end

  assign bank.clear = clear;

  // PAIRING WRITE GUARD
  // A SOLVE holds its slot until its record is written, so the register stays locked from the
  // push up to and including that cycle.
  assign cmd.solve_pending = solve_queued | solve_running;

  // REFUSED CHANNEL FIELDS
  // A command for a channel that is not built, or for the odd lane of a wide pair, holds this slot
  // only until its record is written.
  hdp_compl_t reject_record_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_busy_q <= 1'b0;
    end else if (dispatch && dispatch_refused) begin
      reject_busy_q <= 1'b1;
    end else if (record_taken[NUM_CHANNELS]) begin
      reject_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch && dispatch_refused) begin
      reject_field_q <= dispatch_cmd.channel;
      reject_record_q <= '{
          tag: dispatch_cmd.tag,
          channel: dispatch_cmd.channel[CHANNEL_W-1:0],
          opcode: dispatch_cmd.opcode,
          status: ST_BAD_CHANNEL
      };
    end
  end

  assign record_valid[NUM_CHANNELS] = reject_busy_q;
  assign record[NUM_CHANNELS] = reject_record_q;

  // IDLE CHANNELS
  // A WIDE_MODE change needs both channels of the pair here, counting a refused command whose
  // record is not yet written.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_idle
    assign cmd.chan_idle[c] = cmd.status[c].state == CH_IDLE && slot_free[c] && !queued[c] &&
        !(reject_busy_q && reject_field_q == CMD_CHANNEL_W'(c));
  end

  // PAIR MERGE
  if (WIDE != 0) begin : g_wide
    assign mode_change = cmd.mode_change;

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_lane
      if (c % LANES == 0 && c + 1 < NUM_CHANNELS) begin : g_even
        logic [LANES-1:0] lut_seen_q;
        logic [LANES-1:0] poly_seen_q;
        logic [LANES-1:0] lut_any;
        logic [LANES-1:0] poly_any;

        assign even_wide[c] = cfg.wide[c];
        assign odd_refused[c] = 1'b0;

        // For an odd T the even lane flips a cycle after the odd lane, so a stage counts as
        // swapped once both lanes have reported it.
        assign lut_any = lut_seen_q | bank.lut_swapped[c+:LANES];
        assign poly_any = poly_seen_q | bank.poly_swapped[c+:LANES];

        always_ff @(posedge clk) begin
          if (!rst_n || !cfg.wide[c] || bank.arm[c]) begin
            lut_seen_q  <= '0;
            poly_seen_q <= '0;
          end else begin
            lut_seen_q  <= (&lut_any) ? '0 : lut_any;
            poly_seen_q <= (&poly_any) ? '0 : poly_any;
          end
        end

        // The first lane to tag ends the timeout, because the other lane follows within a cycle.
        assign slot_tag_issued[c]   = cfg.wide[c] ? |bank.tag_issued[c+:LANES] : bank.tag_issued[c];
        assign slot_lut_swapped[c]  = cfg.wide[c] ? &lut_any : bank.lut_swapped[c];
        assign slot_poly_swapped[c] = cfg.wide[c] ? &poly_any : bank.poly_swapped[c];
      end else begin : g_other
        assign even_wide[c] = 1'b0;
        assign odd_refused[c] = (c % LANES == 1) && cfg.wide[c];
        assign slot_tag_issued[c] = bank.tag_issued[c];
        assign slot_lut_swapped[c] = bank.lut_swapped[c];
        assign slot_poly_swapped[c] = bank.poly_swapped[c];
      end
    end
  end else begin : g_narrow
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_mode_change;
    assign unused_mode_change = ^cmd.mode_change;
    /* verilator lint_on UNUSEDSIGNAL */

    assign mode_change = '0;
    assign even_wide = '0;
    assign odd_refused = '0;
    assign slot_tag_issued = bank.tag_issued;
    assign slot_lut_swapped = bank.lut_swapped;
    assign slot_poly_swapped = bank.poly_swapped;
  end

  // CAPTURE BUFFER LEASE
  hdp_seq_lease #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_lease (
      .clk(clk),
      .rst_n(rst_n),
      .lease_timeout(cfg.glob.lease_timeout),
      .request(lease_request),
      .request_capture(lease_capture),
      .release_lease(lease_release),
      .grant(lease_grant),
      .held(lease_held),
      .buffer_active(buffer_queued | buffer_running),
      .fault(fault),
      .engine_owned(owned_any),
      .capture_ok(capture_ok),
      .capture_failed(capture_failed),
      .align_ok(align_ok),
      .align_failed(align_failed),
      .clear(clear),
      .versions(versions),
      .capture_valid(capture_valid),
      .capture_aligned(capture_aligned),
      .capture_versions(capture_versions)
  );

  assign cmd.lease_held = lease_held;
  assign cmd.capture_valid = capture_valid;
  assign cmd.capture_aligned = capture_aligned;

  // ENGINE GRANTS
  hdp_seq_engine #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cap_grant (
      .clk(clk),
      .rst_n(rst_n),
      .slot_req(engine_request[ENGINE_CAPTURE]),
      .slot_job(job),
      .slot_verify(verify),
      .slot_ep_base(ep_base),
      .slot_ep_prev(ep_prev),
      .slot_ep_prev_valid(ep_prev_valid),
      .slot_fault(fault),
      .req(cap_job.req),
      .ready(cap_job.ready),
      .job(cap_job.job),
      .verify(cap_job.verify),
      .ep_base(cap_job.ep_base),
      .ep_prev(cap_job.ep_prev),
      .ep_prev_valid(cap_job.ep_prev_valid),
      .abort(cap_job.abort),
      .done(cap_job.done),
      .owned(engine_owned[ENGINE_CAPTURE]),
      .done_to(engine_done[ENGINE_CAPTURE])
  );

  hdp_seq_engine #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_align_grant (
      .clk(clk),
      .rst_n(rst_n),
      .slot_req(engine_request[ENGINE_ALIGN]),
      .slot_job(job),
      .slot_verify(verify),
      .slot_ep_base(ep_base),
      .slot_ep_prev(ep_prev),
      .slot_ep_prev_valid(ep_prev_valid),
      .slot_fault(fault),
      .req(align_job.req),
      .ready(align_job.ready),
      .job(align_job.job),
      .verify(align_job.verify),
      .ep_base(align_job.ep_base),
      .ep_prev(align_job.ep_prev),
      .ep_prev_valid(align_job.ep_prev_valid),
      .abort(align_job.abort),
      .done(align_job.done),
      .owned(engine_owned[ENGINE_ALIGN]),
      .done_to(engine_done[ENGINE_ALIGN])
  );

  hdp_seq_engine #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_solve_grant (
      .clk(clk),
      .rst_n(rst_n),
      .slot_req(engine_request[ENGINE_SOLVE]),
      .slot_job(job),
      .slot_verify(verify),
      .slot_ep_base(ep_base),
      .slot_ep_prev(ep_prev),
      .slot_ep_prev_valid(ep_prev_valid),
      .slot_fault(fault),
      .req(solve_job.req),
      .ready(solve_job.ready),
      .job(solve_job.job),
      .verify(solve_job.verify),
      .ep_base(solve_job.ep_base),
      .ep_prev(solve_job.ep_prev),
      .ep_prev_valid(solve_job.ep_prev_valid),
      .abort(solve_job.abort),
      .done(solve_job.done),
      .owned(engine_owned[ENGINE_SOLVE]),
      .done_to(engine_done[ENGINE_SOLVE])
  );

  // COMPLETIONS
  hdp_seq_compl #(
      .SLOTS(SLOTS)
  ) u_compl (
      .clk(clk),
      .rst_n(rst_n),
      .record_valid(record_valid),
      .record(record),
      .taken(record_taken),
      .pop(cmd.compl_pop),
      .head_valid(cmd.compl_valid),
      .head(cmd.compl),
      .count(cmd.compl_count),
      .written(cmd.compl_pushed)
  );

endmodule
