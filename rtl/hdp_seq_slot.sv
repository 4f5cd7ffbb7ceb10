// Command slot and adaptation state of one channel.
module hdp_seq_slot
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic         [31:0] wait_timeout,
    input logic                plim_trip,
    input hdp_pairing_t        pairing,       // the channel's PAIRING register
    input logic                wide,          // even lane of a wide pair
    input logic                mode_change,   // pulse, accepted WIDE_MODE change of the pair

    // dispatch
    input  logic     load,
    input  hdp_cmd_t load_cmd,
    output logic     free,

    // commit arming and swaps
    output logic                                arm,
    output hdp_commit_at_e                      arm_at,
    output logic           [SAMPLE_INDEX_W-1:0] arm_sample,
    output logic                                arm_lut,
    output logic                                arm_poly,
    output logic                                disarm,
    output logic                                clear,
    input  logic                                tag_issued,
    input  logic           [SAMPLE_INDEX_W-1:0] sample_index,
    input  logic                                lut_swapped,
    input  logic                                poly_swapped,

    // capture buffer lease and tag
    output logic          lease_request,
    output logic          lease_capture,
    output logic          lease_release,
    input  logic          lease_grant,
    input  logic          lease_held,
    input  logic          capture_valid,
    input  logic          capture_aligned,
    input  hdp_versions_t capture_versions,
    output logic          capture_ok,
    output logic          capture_failed,
    output logic          align_ok,
    output logic          align_failed,
    output logic          buffer_running,
    output hdp_versions_t versions,

    // engine job
    output logic                   job_request,
    output hdp_job_t               job,
    output logic                   verify,
    output logic        [FP_W-1:0] ep_base,
    output logic        [FP_W-1:0] ep_prev,
    output logic                   ep_prev_valid,
    input  logic                   engine_owned,
    input  logic                   job_done,
    input  hdp_status_e            job_status,
    input  logic        [FP_W-1:0] job_ep,
    input  logic                   job_ep_rose,
    input  logic                   job_ep_close,
    output logic                   fault,

    // completion record
    output logic       record_valid,
    output hdp_compl_t record,
    input  logic       record_taken,

    // status towards the registers
    output logic             snapshot,
    output hdp_chan_status_t status,
    output logic             poly_staged,
    output logic             lut_staged,
    output logic             commit_armed,
    output logic             solve_running
);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_CHECK,
    PH_LEASE,
    PH_JOB,
    PH_ARM,
    PH_TAG,
    PH_FLIP,
    PH_DONE
  } phase_e;

  typedef enum logic [1:0] {
    SHADOW_EMPTY,
    SHADOW_STAGED,
    SHADOW_PREVIOUS
  } shadow_e;

  localparam logic [SAMPLE_INDEX_W-1:0] AHEAD_MAX = SAMPLE_INDEX_W'(COMMIT_AHEAD_MAX);
  localparam int TERMS = int'(CROSS_TERMS);  // signed, so lint accepts a build without terms

  // SLOT REGISTERS
  phase_e phase_q;
  hdp_cmd_t cmd_q;
  hdp_status_e result_q;
  hdp_job_t job_q;
  logic rollback_q;  // the armed swap undoes the unverified commit
  logic swap_lut_q;
  logic swap_poly_q;
  logic lut_wait_q;
  logic poly_wait_q;
  logic [31:0] timer_q;

  // CHANNEL STATE
  hdp_chan_state_e state_q;
  logic [7:0] round_q;
  logic converged_q;
  shadow_e shadow_poly_q;
  shadow_e shadow_lut_q;
  hdp_versions_t versions_q;
  logic [FP_W-1:0] candidate_ep_q;  // baseline of the staged candidate
  logic unverified_q;
  hdp_stage_e unverified_stage_q;
  logic [FP_W-1:0] unverified_base_q;
  hdp_chan_state_e unverified_state_q;  // state to restore on rollback
  logic [FP_W-1:0] kept_ep_poly_q;  // EP of the last kept version that has one
  logic kept_ep_poly_valid_q;
  logic [FP_W-1:0] kept_ep_lut_q;
  logic kept_ep_lut_valid_q;
  logic [FP_W-1:0] live_ep_q;
  logic capture_known_q;
  logic [CAP_LEN_W-1:0] capture_len_q;
  hdp_trig_e capture_trig_q;
  logic align_known_q;
  logic [6:0] align_win_q;
  logic trip_q;
  hdp_pairing_t pairing_q;  // SOLVE's copy taken at dispatch

  // COMMAND FIELDS
  hdp_opcode_e opcode;
  logic [CAP_LEN_W-1:0] arg_len;
  logic [6:0] arg_win;
  logic [1:0] arg_at;
  logic in_fault;
  logic trip_rise;
  logic fault_now;  // in FAULT or entering it in this cycle
  logic stale;
  logic buffer_opcode;

  assign opcode = cmd_q.opcode;
  assign arg_len = cmd_q.arg[CAP_LEN_W-1:0];
  assign arg_win = cmd_q.arg[6:0];
  assign arg_at = cmd_q.arg[1:0];
  assign in_fault = (state_q == CH_FAULT);
  assign trip_rise = plim_trip && !trip_q;
  assign fault_now = in_fault || trip_rise;
  assign stale = (capture_versions != versions_q);
  assign buffer_opcode = opcode inside {OP_CAPTURE, OP_ALIGN, OP_SOLVE, OP_LMS, OP_VERIFY};

  // DISPATCH CHECKS
  logic check_finish;
  hdp_status_e check_status;
  logic check_lease;
  logic check_job;
  logic check_arm;
  hdp_job_t check_job_fields;

  hdp_seq_check #(
      .CHANNEL(CHANNEL),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .CROSS_TERMS(CROSS_TERMS)
  ) u_check (
      .cmd(cmd_q),
      .state(state_q),
      .converged(converged_q),
      .poly_staged(shadow_poly_q == SHADOW_STAGED),
      .lut_staged(shadow_lut_q == SHADOW_STAGED),
      .capture_valid(capture_valid),
      .capture_aligned(capture_aligned),
      .stale(stale),
      .lease_held(lease_held),
      .capture_known(capture_known_q),
      .capture_trig(capture_trig_q),
      .capture_len(capture_len_q),
      .align_known(align_known_q),
      .pairing(pairing_q),
      .wide(wide),
      .finish(check_finish),
      .status(check_status),
      .lease(check_lease),
      .job(check_job),
      .arm(check_arm),
      .job_fields(check_job_fields)
  );

  // COMMIT TIMING
  logic [SAMPLE_INDEX_W-1:0] distance;
  logic late;

  assign distance = cmd_q.param - sample_index;
  assign late = !rollback_q && (hdp_commit_at_e'(arg_at) == AT_SAMPLE) &&
      ((distance == '0) || (distance > AHEAD_MAX));

  // PHASE DECISIONS
  logic checking;
  logic lease_lost;
  logic job_abandon;
  logic job_finished;
  logic measured;
  logic rose;
  logic unaligned_rollback;
  logic tag_drop;
  logic flips_done;
  logic finish;
  hdp_status_e finish_status;
  logic start_rollback;
  logic next_align;
  logic next_ep;

  assign checking = (phase_q == PH_CHECK);
  assign lease_lost = (phase_q == PH_LEASE) && !lease_capture && !capture_valid;
  assign job_abandon = (phase_q == PH_JOB) && fault_now && !engine_owned;
  assign job_finished = (phase_q == PH_JOB) && job_done && !fault_now;
  assign measured = (job_q.kind inside {JOB_SOLVE, JOB_LMS, JOB_EP}) && (job_status != ST_FAULT);
  assign rose = measured && verify && job_ep_rose;
  assign unaligned_rollback = (opcode == OP_VERIFY) && verify && (job_status == ST_ALIGN_RANGE);
  assign tag_drop = (phase_q == PH_TAG) && !tag_issued &&
      (fault_now || (!rollback_q && timer_q == '0));
  assign flips_done = (phase_q == PH_FLIP) && !(lut_wait_q && !lut_swapped) &&
      !(poly_wait_q && !poly_swapped);

  always_comb begin
    finish = 1'b0;
    finish_status = ST_OK;
    start_rollback = 1'b0;
    next_align = 1'b0;
    next_ep = 1'b0;
    capture_ok = 1'b0;
    capture_failed = 1'b0;
    align_ok = 1'b0;
    align_failed = 1'b0;
    lease_release = 1'b0;

    unique case (phase_q)
      PH_CHECK: begin
        // A trip in this cycle ends every command but STATUS, so a CLEAR then changes nothing.
        if (trip_rise && opcode != OP_STATUS) begin
          finish = 1'b1;
          finish_status = ST_FAULT;
        end else begin
          finish = check_finish;
          finish_status = check_status;
        end
      end
      PH_LEASE: begin
        if (fault_now) begin
          finish = 1'b1;
          finish_status = ST_FAULT;
        end else if (lease_lost) begin
          finish = 1'b1;
          finish_status = ST_NO_CAPTURE;
        end
      end
      PH_JOB: begin
        // The engine's own status is dropped once the channel trips, also when it reports the
        // trip itself (a capture returns CAPTURE_ABORT a cycle before it sees the abort).
        if (job_abandon || (job_done && fault_now)) begin
          finish = 1'b1;
          finish_status = ST_FAULT;
        end else if (job_finished) begin
          unique case (job_q.kind)
            JOB_CAPTURE: begin
              if (job_status == ST_OK) begin
                capture_ok = 1'b1;
                next_align = (opcode == OP_VERIFY);
                finish = !next_align;
              end else begin
                capture_failed = 1'b1;
                lease_release = 1'b1;
                finish = 1'b1;
                finish_status = job_status;
              end
            end
            JOB_ALIGN: begin
              if (job_status == ST_OK) begin
                align_ok = 1'b1;
                next_ep  = (opcode == OP_VERIFY);
                finish   = !next_ep;
              end else begin
                // A bank whose recapture cannot be aligned is not kept on air, so VERIFY rolls an
                // unverified commit back as it would on a rise.
                align_failed = 1'b1;
                start_rollback = unaligned_rollback;
                lease_release = unaligned_rollback;
                finish = !unaligned_rollback;
                finish_status = job_status;
              end
            end
            default: begin
              lease_release = rose || (job_q.kind inside {JOB_SOLVE, JOB_LMS});
              start_rollback = rose;
              finish = !rose;
              finish_status = job_status;
            end
          endcase
        end
      end
      PH_ARM: begin
        if (fault_now) begin
          finish = 1'b1;
          finish_status = ST_FAULT;
        end else if (late) begin
          finish = 1'b1;
          finish_status = ST_LATE;
        end
      end
      PH_TAG: begin
        if (tag_drop) begin
          finish = 1'b1;
          finish_status = fault_now ? ST_FAULT : ST_TIMEOUT;
        end
      end
      PH_FLIP: begin
        finish = flips_done;
        finish_status = result_q;
      end
      default: ;
    endcase
  end

  // SLOT SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      result_q <= ST_OK;
      rollback_q <= 1'b0;
      swap_lut_q <= 1'b0;
      swap_poly_q <= 1'b0;
      lut_wait_q <= 1'b0;
      poly_wait_q <= 1'b0;
      timer_q <= '0;
    end else begin
      unique case (phase_q)
        PH_IDLE: begin
          if (load) phase_q <= PH_CHECK;
        end
        PH_CHECK: begin
          rollback_q  <= 1'b0;
          swap_lut_q  <= (shadow_lut_q == SHADOW_STAGED);
          swap_poly_q <= (shadow_poly_q == SHADOW_STAGED);
          result_q    <= ST_OK;
          if (check_lease) phase_q <= PH_LEASE;
          if (check_job) phase_q <= PH_JOB;
          if (check_arm) phase_q <= PH_ARM;
        end
        PH_LEASE: begin
          if (lease_grant) phase_q <= PH_JOB;
        end
        PH_JOB: begin
          if (start_rollback) begin
            phase_q     <= PH_ARM;
            rollback_q  <= 1'b1;
            swap_lut_q  <= (unverified_stage_q == STAGE_LUT);
            swap_poly_q <= (unverified_stage_q == STAGE_POLY);
            result_q    <= ST_ROLLED_BACK;
          end
        end
        PH_ARM: begin
          phase_q     <= PH_TAG;
          timer_q     <= wait_timeout;
          lut_wait_q  <= swap_lut_q;
          poly_wait_q <= swap_poly_q;
        end
        PH_TAG: begin
          if (tag_issued) phase_q <= PH_FLIP;
          timer_q <= timer_q - 32'(timer_q != '0);
        end
        PH_FLIP: begin
          if (lut_swapped) lut_wait_q <= 1'b0;
          if (poly_swapped) poly_wait_q <= 1'b0;
        end
        PH_DONE: begin
          if (record_taken) phase_q <= PH_IDLE;
        end
        default: phase_q <= PH_IDLE;
      endcase

      if (finish) begin
        phase_q  <= PH_DONE;
        result_q <= finish_status;
      end
    end
  end

  // PAIRING COPY
  // Terms that the build does not have are dropped here, so neither the checks nor the job see
  // them.
  hdp_pairing_t pairing_built;

  always_comb begin
    pairing_built = PAIRING_NONE;
    for (int term = 0; term < TERMS; term++) pairing_built[term] = pairing[term];
  end

  // Command and job fields are data, loaded at dispatch and at each job step.
  always_ff @(posedge clk) begin
    if (load && phase_q == PH_IDLE) begin
      cmd_q <= load_cmd;
      pairing_q <= pairing_built;
    end
    if (checking) job_q <= check_job_fields;
    if (next_align) begin
      job_q.kind <= JOB_ALIGN;
      job_q.win  <= align_win_q;
    end
    if (next_ep) job_q.kind <= JOB_EP;
  end

  // CHANNEL STATE
  logic commit_applied;
  logic rollback_applied;
  logic verified;
  logic clearing;
  logic resetting;  // CLEAR or a mode change

  assign commit_applied = flips_done && !rollback_q;
  assign rollback_applied = flips_done && rollback_q;
  assign verified = job_finished && measured && verify && !rose;
  assign clearing = checking && check_finish && (check_status == ST_OK) && (opcode == OP_CLEAR) &&
      !trip_rise;
  assign resetting = clearing || mode_change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CH_IDLE;
      round_q <= '0;
      converged_q <= 1'b0;
      shadow_poly_q <= SHADOW_EMPTY;
      shadow_lut_q <= SHADOW_EMPTY;
      versions_q <= '0;
      unverified_q <= 1'b0;
      unverified_stage_q <= STAGE_POLY;
      unverified_state_q <= CH_IDLE;
      kept_ep_poly_valid_q <= 1'b0;
      kept_ep_lut_valid_q <= 1'b0;
      live_ep_q <= FLOAT_ZERO;
      capture_known_q <= 1'b0;
      align_known_q <= 1'b0;
      trip_q <= 1'b0;
    end else begin
      // A trip that outlives a CLEAR, because the limiter decided it in the CLEAR cycle, is then seen
      // as a new one.
      trip_q <= plim_trip && !clearing;

      // remembered settings for VERIFY
      if (checking && check_lease && opcode == OP_CAPTURE) capture_known_q <= 1'b1;
      if (checking && (check_lease || check_job) && opcode == OP_ALIGN) align_known_q <= 1'b1;

      // EP and verification
      if (job_finished && measured) live_ep_q <= job_ep;
      // The solver runs its close test only on a job that completes, so a SINGULAR fit records
      // the EP but leaves the converged flag as it was.
      if (verified) begin
        unverified_q <= 1'b0;
        if (unverified_stage_q == STAGE_POLY) begin
          if (kept_ep_poly_valid_q && job_status == ST_OK) converged_q <= job_ep_close;
          kept_ep_poly_valid_q <= 1'b1;
        end else begin
          if (kept_ep_lut_valid_q && job_status == ST_OK &&
              state_q inside {CH_TABLE, CH_TRACKING}) begin
            state_q <= job_ep_close ? CH_TRACKING : CH_TABLE;
          end
          kept_ep_lut_valid_q <= 1'b1;
        end
      end

      // staged candidates
      if (job_finished && job_q.kind == JOB_SOLVE && !rose) begin
        shadow_poly_q <= (job_status == ST_OK) ? SHADOW_STAGED :
            (shadow_poly_q == SHADOW_STAGED) ? SHADOW_EMPTY : shadow_poly_q;
      end
      if (finish && finish_status != ST_OK && shadow_poly_q == SHADOW_STAGED &&
          opcode == OP_SOLVE) begin
        shadow_poly_q <= SHADOW_EMPTY;
      end
      if (job_finished && job_q.kind == JOB_LMS && !rose && job_status == ST_OK) begin
        shadow_lut_q <= SHADOW_STAGED;
      end
      if (finish && finish_status != ST_OK && shadow_lut_q == SHADOW_STAGED &&
          opcode == OP_LMS) begin
        shadow_lut_q <= SHADOW_EMPTY;
      end

      // commit
      if (commit_applied) begin
        unverified_q <= 1'b1;
        unverified_state_q <= state_q;
        if (swap_poly_q) begin
          unverified_stage_q <= STAGE_POLY;
          versions_q.poly <= versions_q.poly + 1'b1;
          shadow_poly_q <= SHADOW_PREVIOUS;
          round_q <= round_q + 1'b1;
          if (state_q == CH_IDLE) state_q <= CH_POLY;
        end
        if (swap_lut_q) begin
          unverified_stage_q <= STAGE_LUT;
          versions_q.lut <= versions_q.lut + 1'b1;
          shadow_lut_q <= SHADOW_PREVIOUS;
          if (state_q == CH_POLY) state_q <= CH_TABLE;
        end
      end

      // rollback
      if (rollback_applied) begin
        unverified_q <= 1'b0;
        if (!in_fault) state_q <= unverified_state_q;
        if (swap_poly_q) begin
          versions_q.poly <= versions_q.poly - 1'b1;
          shadow_poly_q <= SHADOW_EMPTY;
          round_q <= round_q - 1'b1;
        end
        if (swap_lut_q) begin
          versions_q.lut <= versions_q.lut - 1'b1;
          shadow_lut_q   <= SHADOW_EMPTY;
        end
      end

      // clear
      if (resetting) begin
        state_q <= CH_IDLE;
        round_q <= '0;
        converged_q <= 1'b0;
        shadow_poly_q <= SHADOW_EMPTY;
        shadow_lut_q <= SHADOW_EMPTY;
        versions_q <= '0;
        unverified_q <= 1'b0;
        kept_ep_poly_valid_q <= 1'b0;
        kept_ep_lut_valid_q <= 1'b0;
        live_ep_q <= FLOAT_ZERO;
      end

      if (trip_rise) state_q <= CH_FAULT;
    end
  end

  // Values kept beside the control state; each is read only while its flag is set.
  always_ff @(posedge clk) begin
    if (checking && check_lease && opcode == OP_CAPTURE) begin
      capture_len_q  <= arg_len;
      capture_trig_q <= hdp_trig_e'(cmd_q.param[0]);
    end
    if (checking && (check_lease || check_job) && opcode == OP_ALIGN) align_win_q <= arg_win;
    if (job_finished && job_q.kind inside {JOB_SOLVE, JOB_LMS} && !rose &&
        job_status == ST_OK) begin
      candidate_ep_q <= job_ep;
    end
    if (commit_applied) unverified_base_q <= candidate_ep_q;
    if (verified && unverified_stage_q == STAGE_POLY) kept_ep_poly_q <= job_ep;
    if (verified && unverified_stage_q == STAGE_LUT) kept_ep_lut_q <= job_ep;
  end

  // BANK INTERFACE
  assign arm = (phase_q == PH_ARM) && !fault_now && !late;
  assign arm_at = rollback_q ? AT_NOW : hdp_commit_at_e'(arg_at);
  assign arm_sample = cmd_q.param;
  assign arm_lut = swap_lut_q;
  assign arm_poly = swap_poly_q;
  assign disarm = tag_drop;
  assign clear = resetting;

  // LEASE AND JOBS
  assign lease_capture = opcode inside {OP_CAPTURE, OP_VERIFY};
  assign lease_request = (phase_q == PH_LEASE) && !fault_now && !lease_lost;
  assign buffer_running = (phase_q != PH_IDLE) && buffer_opcode;
  assign versions = versions_q;

  assign job_request = (phase_q == PH_JOB) && !fault_now;
  assign job = job_q;
  assign verify = unverified_q;
  assign ep_base = unverified_base_q;
  assign ep_prev = (unverified_stage_q == STAGE_LUT) ? kept_ep_lut_q : kept_ep_poly_q;
  assign ep_prev_valid = unverified_q &&
      ((unverified_stage_q == STAGE_LUT) ? kept_ep_lut_valid_q : kept_ep_poly_valid_q);
  assign fault = in_fault;

  // COMPLETION AND STATUS
  assign free = (phase_q == PH_IDLE);
  assign record_valid = (phase_q == PH_DONE);
  assign record = '{
          tag: cmd_q.tag,
          channel: cmd_q.channel[CHANNEL_W-1:0],
          opcode: cmd_q.opcode,
          status: result_q
      };
  assign snapshot = checking && check_finish && (check_status == ST_OK) && (opcode == OP_STATUS);

  assign status = '{
          state: state_q,
          round: round_q,
          converged: converged_q,
          ep: live_ep_q,
          fault: in_fault
      };
  assign poly_staged = (shadow_poly_q == SHADOW_STAGED);
  assign lut_staged = (shadow_lut_q == SHADOW_STAGED);
  assign commit_armed = phase_q inside {PH_ARM, PH_TAG, PH_FLIP};
  assign solve_running = (phase_q != PH_IDLE) && (opcode == OP_SOLVE);

endmodule
