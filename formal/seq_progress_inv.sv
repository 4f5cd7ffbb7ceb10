// Invariants that make the slot bound of seq_progress_wrap inductive.
module seq_progress_inv #(
    parameter  int unsigned CHANNELS  = 1,
    parameter  int unsigned READY_MAX = 2,
    parameter  int unsigned DONE_MAX  = 6,
    parameter  int unsigned TAG_MAX   = 4,
    parameter  int unsigned FLIP_MAX  = 4,
    parameter  int unsigned POP_MAX   = 2,
    parameter  int unsigned WAIT_MAX  = 4,
    parameter  int unsigned LEASE_MAX = 4,
    localparam int unsigned ENGINES   = 3,
    localparam int unsigned SLOTS     = CHANNELS + 1,
    localparam int unsigned INDEX_W   = CHANNELS > 1 ? $clog2(CHANNELS) : 1
) (
    input logic clk,
    input logic rst_n,

    // environment of the wrapper
    input logic [        31:0]      wait_timeout,
    input logic [        31:0]      lease_timeout,
    input logic [ ENGINES-1:0]      running,
    input logic [ ENGINES-1:0][7:0] ready_wait,
    input logic [ ENGINES-1:0][7:0] done_wait,
    input logic [CHANNELS-1:0]      armed,
    input logic [CHANNELS-1:0]      flipping,
    input logic [CHANNELS-1:0][7:0] tag_wait,
    input logic [CHANNELS-1:0][7:0] flip_wait,
    input logic [         7:0]      pop_wait,

    // channel slots
    input logic [CHANNELS-1:0][ 2:0] phase,
    input logic [CHANNELS-1:0][ 2:0] job_kind,
    input logic [CHANNELS-1:0][15:0] age,
    input logic [CHANNELS-1:0]       buffer_queued,
    input logic [CHANNELS-1:0]       buffer_running,

    // lease and engine grants
    input logic                            lease_valid,
    input logic [INDEX_W-1:0]              lease_owner,
    input logic [       31:0]              idle_count,
    input logic [ENGINES-1:0][        1:0] engine_state,
    input logic [ENGINES-1:0][INDEX_W-1:0] engine_owner,

    // completions, the last slot for refused channel fields
    input logic                        reject_busy,
    input logic [SLOTS-1:0]            record_valid,
    input logic [SLOTS-1:0]            waiting,
    input logic [SLOTS-1:0][SLOTS-1:0] older_q,
    input logic [SLOTS-1:0][SLOTS-1:0] older,
    input logic [      4:0]            fifo_stored,
    input logic                        fifo_head_valid
);

  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_CHECK = 3'd1;
  localparam logic [2:0] PH_LEASE = 3'd2;
  localparam logic [2:0] PH_JOB = 3'd3;
  localparam logic [2:0] PH_ARM = 3'd4;
  localparam logic [2:0] PH_TAG = 3'd5;
  localparam logic [2:0] PH_FLIP = 3'd6;
  localparam logic [2:0] PH_DONE = 3'd7;
  localparam logic [2:0] JOB_CAPTURE = 3'd0;
  localparam logic [2:0] JOB_ALIGN = 3'd1;
  localparam logic [2:0] JOB_EP = 3'd4;
  localparam logic [1:0] ENG_FREE = 2'd0;
  localparam logic [1:0] ENG_REQUEST = 2'd1;
  localparam logic [1:0] ENG_RUN = 2'd2;

  // STAGE LENGTHS
  // Last cycle of each stage, counted from 0 at its first cycle. A lease held by another channel
  // ends within LEASE_TIMEOUT cycles, because its owner has no buffer command, and a record waits
  // behind the older records of every other slot.
  localparam int unsigned LEASE_LAST = (CHANNELS > 1) ? LEASE_MAX : 0;
  localparam int unsigned JOB_LAST = READY_MAX + DONE_MAX + 2;
  localparam int unsigned TAG_LAST = TAG_MAX;
  localparam int unsigned FLIP_LAST = FLIP_MAX;
  localparam int unsigned DONE_LAST = SLOTS * (POP_MAX + 1);

  // Largest slot age on the first cycle of each stage. A VERIFY runs the capture, alignment and EP
  // jobs in turn, and any job can end in a rollback, which arms the swap back.
  localparam int unsigned CAPTURE_FIRST = 2 + LEASE_LAST;
  localparam int unsigned ALIGN_FIRST = CAPTURE_FIRST + JOB_LAST + 1;
  localparam int unsigned EP_FIRST = ALIGN_FIRST + JOB_LAST + 1;
  localparam int unsigned ARM_FIRST = EP_FIRST + JOB_LAST + 1;
  localparam int unsigned TAG_FIRST = ARM_FIRST + 1;
  localparam int unsigned FLIP_FIRST = TAG_FIRST + TAG_LAST + 1;
  localparam int unsigned DONE_FIRST = FLIP_FIRST + FLIP_LAST + 1;
  localparam int unsigned AGE_MAX = DONE_FIRST + DONE_LAST + 1;  // on the IDLE cycle after

  function automatic int unsigned first_age(input logic [2:0] phase_now, input logic [2:0] kind);
    unique case (phase_now)
      PH_CHECK: return 0;
      PH_LEASE: return 1;
      PH_JOB: begin
        if (kind == JOB_ALIGN) return ALIGN_FIRST;
        if (kind == JOB_EP) return EP_FIRST;
        return CAPTURE_FIRST;
      end
      PH_ARM:   return ARM_FIRST;
      PH_TAG:   return TAG_FIRST;
      PH_FLIP:  return FLIP_FIRST;
      PH_DONE:  return DONE_FIRST;
      default:  return AGE_MAX;
    endcase
  endfunction

  function automatic logic [1:0] engine_of(input logic [2:0] kind);
    unique case (kind)
      JOB_CAPTURE: return 2'd0;
      JOB_ALIGN: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // FIFO
  logic full;

  assign full = (6'(fifo_stored) + 6'(fifo_head_valid)) == 6'd16;

  // COMPLETION WAIT
  // Cycles a record may still wait: each older record and a full FIFO cost a pop, which comes
  // within POP_MAX cycles, and one write.
  logic [SLOTS-1:0][7:0] done_left;

  for (genvar i = 0; i < SLOTS; i++) begin : g_done_left
    logic [3:0] ahead;

    always_comb begin
      ahead = 4'(full);
      for (int j = 0; j < SLOTS; j++) begin
        if (j != i && record_valid[j] && older[j][i]) ahead = ahead + 1'b1;
      end
      done_left[i] = (ahead != '0) ? 8'(ahead) * 8'(POP_MAX + 1) - pop_wait : '0;
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (rst_n) begin
      assert (wait_timeout <= WAIT_MAX);
      assert (lease_timeout <= LEASE_MAX);
      for (int e = 0; e < ENGINES; e++) begin
        assert (engine_state[e] != 2'd3);
        assert (running[e] == (engine_state[e] == ENG_RUN));
        assert (ready_wait[e] <= READY_MAX);
        assert (done_wait[e] <= DONE_MAX);
        if (engine_state[e] != ENG_REQUEST) assert (ready_wait[e] == '0);
        if (!running[e]) assert (done_wait[e] == '0);
      end
      for (int c = 0; c < CHANNELS; c++) begin
        assert (armed[c] == (phase[c] == PH_TAG));
        assert (tag_wait[c] <= TAG_MAX);
        assert (flip_wait[c] <= FLIP_MAX);
        if (!flipping[c]) assert (flip_wait[c] == '0);
      end
      assert (pop_wait <= POP_MAX);
      if (!fifo_head_valid) assert (pop_wait == '0);
    end
  end

  // GRANTS
  // Only the lease owner runs a job, so an engine that is not free belongs to the one slot in
  // PH_JOB, and buffer commands of one channel at a time leave the lease to that channel.
  always_comb begin
    if (rst_n) begin
      assert (((buffer_queued | buffer_running) & ((buffer_queued | buffer_running) - 1'b1)) == '0);
      assert (idle_count <= lease_timeout);
      if (lease_valid) assert (32'(lease_owner) < CHANNELS);
      for (int e = 0; e < ENGINES; e++) begin
        if (engine_state[e] != ENG_FREE) begin
          assert (32'(engine_owner[e]) < CHANNELS);
          assert (phase[engine_owner[e]] == PH_JOB);
          assert (engine_of(job_kind[engine_owner[e]]) == 2'(e));
        end
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (phase[c] inside {PH_LEASE, PH_JOB}) assert (buffer_running[c]);
        if (phase[c] == PH_JOB) assert (lease_valid && lease_owner == INDEX_W'(c));
      end
    end
  end

  // COMPLETION ORDER
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        assert (record_valid[c] == (phase[c] == PH_DONE));
        if (waiting[c]) assert (phase[c] == PH_DONE);
      end
      assert (record_valid[CHANNELS] == reject_busy);
      if (waiting[CHANNELS]) assert (reject_busy);
      for (int i = 0; i < SLOTS; i++) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (i != j && waiting[i] && waiting[j]) begin
            assert (older_q[i][j] != older_q[j][i]);
            for (int k = 0; k < SLOTS; k++) begin
              if (k != i && k != j && waiting[k] && older_q[i][j] && older_q[j][k])
                assert (older_q[i][k]);
            end
          end
        end
      end
      assert (6'(fifo_stored) + 6'(fifo_head_valid) <= 6'd16);
      if (!fifo_head_valid) assert (fifo_stored == '0);
    end
  end

  // STAGE TIMING
  // A stage is a phase, and in PH_JOB the job kind too. The checker counts the cycles since the
  // stage began and bounds the slot age by the largest age at which the stage can begin.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_stage
    logic [3:0] stage;
    logic [3:0] stage_q;
    logic [7:0] run_q;
    logic [7:0] stage_age;
    logic [1:0] engine;

    assign stage = (phase[c] == PH_JOB) ? {1'b1, job_kind[c]} : {1'b0, phase[c]};
    assign stage_age = (stage == stage_q) ? run_q + 1'b1 : '0;
    assign engine = engine_of(job_kind[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_q <= {1'b0, PH_IDLE};
        run_q   <= '0;
      end else begin
        stage_q <= stage;
        run_q   <= stage_age;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (phase[c] inside {PH_CHECK, PH_ARM}) assert (stage_age == '0);
        if (phase[c] inside {PH_LEASE, PH_JOB}) assert (job_kind[c] <= JOB_EP);
        if (phase[c] == PH_LEASE) begin
          if (lease_valid && lease_owner != INDEX_W'(c)) begin
            assert (32'(stage_age) + idle_count <= LEASE_LAST);
          end else begin
            assert (stage_age == '0);
          end
        end
        if (phase[c] == PH_JOB) begin
          assert (stage_age <= JOB_LAST);
          unique case (engine_state[engine])
            ENG_FREE: assert (stage_age == '0);
            ENG_REQUEST: begin
              assert (engine_owner[engine] == INDEX_W'(c));
              assert (32'(stage_age) == 32'(ready_wait[engine]) + 1);
            end
            default: begin
              assert (engine_owner[engine] == INDEX_W'(c));
              assert (32'(stage_age) <= 32'(done_wait[engine]) + READY_MAX + 2);
            end
          endcase
        end
        if (phase[c] == PH_TAG) begin
          assert (stage_age <= TAG_LAST);
          assert (stage_age == tag_wait[c]);
        end
        if (phase[c] == PH_FLIP) begin
          assert (stage_age <= FLIP_LAST);
          assert (flipping[c] && stage_age <= flip_wait[c]);
        end
        if (phase[c] == PH_DONE) begin
          assert (waiting[c] == (stage_age != '0));
          assert (32'(stage_age) + 32'(done_left[c]) <= DONE_LAST);
        end
        if (phase[c] == PH_IDLE)
          assert (age[c] <= AGE_MAX);
          else assert (32'(age[c]) <= first_age(phase[c], job_kind[c]) + 32'(stage_age));
      end
    end
  end

endmodule

bind seq_progress_wrap seq_progress_inv #(
    .CHANNELS (CHANNELS),
    .READY_MAX(READY_MAX),
    .DONE_MAX (DONE_MAX),
    .TAG_MAX  (TAG_MAX),
    .FLIP_MAX (FLIP_MAX),
    .POP_MAX  (POP_MAX),
    .WAIT_MAX (WAIT_MAX),
    .LEASE_MAX(LEASE_MAX)
) u_inv (
    .clk(clk),
    .rst_n(rst_n),
    .wait_timeout(wait_timeout_q),
    .lease_timeout(lease_timeout_q),
    .running(running_q),
    .ready_wait(ready_wait_q),
    .done_wait(done_wait_q),
    .armed(armed_q),
    .flipping(flipping_q),
    .tag_wait(tag_wait_q),
    .flip_wait(flip_wait_q),
    .pop_wait(pop_wait_q),
    .phase(slot_phase),
    .job_kind(slot_job_kind),
    .age(slot_age),
    .buffer_queued(u_seq.buffer_queued),
    .buffer_running(u_seq.buffer_running),
    .lease_valid(u_seq.u_lease.lease_valid_q),
    .lease_owner(u_seq.u_lease.owner_q),
    .idle_count(u_seq.u_lease.idle_count_q),
    .engine_state({
      u_seq.u_solve_grant.state_q, u_seq.u_align_grant.state_q, u_seq.u_cap_grant.state_q
    }),
    .engine_owner({
      u_seq.u_solve_grant.owner_q, u_seq.u_align_grant.owner_q, u_seq.u_cap_grant.owner_q
    }),
    .reject_busy(u_seq.reject_busy_q),
    .record_valid(u_seq.record_valid),
    .waiting(u_seq.u_compl.waiting_q),
    .older_q(u_seq.u_compl.older_q),
    .older(u_seq.u_compl.older),
    .fifo_stored(u_seq.u_compl.u_fifo.stored_q),
    .fifo_head_valid(u_seq.u_compl.u_fifo.head_valid_q)
);
