// Invariants that make the slot bound of seq_progress_wrap inductive, for one channel.
module seq_progress_inv #(
    parameter  int unsigned CHANNELS  = 1,
    parameter  int unsigned READY_MAX = 2,
    parameter  int unsigned DONE_MAX  = 6,
    parameter  int unsigned TAG_MAX   = 4,
    parameter  int unsigned FLIP_MAX  = 4,
    parameter  int unsigned POP_MAX   = 2,
    parameter  int unsigned WAIT_MAX  = 4,
    parameter  int unsigned LEASE_MAX = 4,
    localparam int unsigned ENGINES   = 3
) (
    input logic clk,
    input logic rst_n,

    // environment of the wrapper
    input logic [       31:0]      wait_timeout,
    input logic [       31:0]      lease_timeout,
    input logic [ENGINES-1:0]      running,
    input logic [ENGINES-1:0][7:0] ready_wait,
    input logic [ENGINES-1:0][7:0] done_wait,
    input logic                    armed,
    input logic                    flipping,
    input logic [        7:0]      tag_wait,
    input logic [        7:0]      flip_wait,
    input logic [        7:0]      pop_wait,

    // channel slot
    input logic [ 2:0] phase,
    input logic [ 2:0] job_kind,
    input logic [15:0] age,

    // lease and engine grants
    input logic                    lease_valid,
    input logic                    lease_owner,
    input logic [ENGINES-1:0][1:0] engine_state,
    input logic [ENGINES-1:0]      engine_owner,

    // completions, slot 0 for the channel and slot 1 for refused channel fields
    input logic            reject_busy,
    input logic [1:0]      waiting,
    input logic [1:0][1:0] older,
    input logic [4:0]      fifo_stored,
    input logic            fifo_head_valid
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

  if (CHANNELS != 1) begin : g_channels_check
    $error("seq_progress_inv holds for one channel only");
  end

  // STAGE LENGTHS
  // Last cycle of each stage, counted from 0 at its first cycle.
  localparam int unsigned JOB_LAST = READY_MAX + DONE_MAX + 2;
  localparam int unsigned TAG_LAST = TAG_MAX;
  localparam int unsigned FLIP_LAST = FLIP_MAX;
  localparam int unsigned DONE_LAST = 2 * POP_MAX + 2;

  // Largest slot age on the first cycle of each stage. A VERIFY runs the capture, alignment and EP
  // jobs in turn, and any job can end in a rollback, which arms the swap back.
  localparam int unsigned CAPTURE_FIRST = 2;
  localparam int unsigned ALIGN_FIRST = CAPTURE_FIRST + JOB_LAST + 1;
  localparam int unsigned EP_FIRST = ALIGN_FIRST + JOB_LAST + 1;
  localparam int unsigned ARM_FIRST = EP_FIRST + JOB_LAST + 1;
  localparam int unsigned TAG_FIRST = ARM_FIRST + 1;
  localparam int unsigned FLIP_FIRST = TAG_FIRST + TAG_LAST + 1;
  localparam int unsigned DONE_FIRST = FLIP_FIRST + FLIP_LAST + 1;
  localparam int unsigned AGE_MAX = DONE_FIRST + DONE_LAST + 1;  // on the IDLE cycle after

  // STAGE
  // A stage is a phase, and in PH_JOB the job kind too.
  logic [3:0] stage;
  logic [3:0] stage_q;
  logic [7:0] run_q;
  logic [7:0] stage_age;
  logic [1:0] engine;

  assign stage = (phase == PH_JOB) ? {1'b1, job_kind} : {1'b0, phase};
  assign stage_age = (stage == stage_q) ? run_q + 1'b1 : '0;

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
    unique case (job_kind)
      JOB_CAPTURE: engine = 2'd0;
      JOB_ALIGN: engine = 2'd1;
      default: engine = 2'd2;
    endcase
  end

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

  // COMPLETION WAIT
  // Cycles the record of the slot may still wait: a pop within POP_MAX cycles when the FIFO is
  // full, and one refused record written ahead of it when that one finished first.
  logic full;
  logic reject_ahead;
  logic [7:0] done_left;

  assign full = (6'(fifo_stored) + 6'(fifo_head_valid)) == 6'd16;
  assign reject_ahead = reject_busy && waiting[1] && (!waiting[0] || older[1][0]);

  always_comb begin
    if (full && reject_ahead) done_left = 8'(2 * POP_MAX + 2) - pop_wait;
    else if (full || reject_ahead) done_left = 8'(POP_MAX + 1) - pop_wait;
    else done_left = '0;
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
      assert (armed == (phase == PH_TAG));
      assert (tag_wait <= TAG_MAX);
      assert (flip_wait <= FLIP_MAX);
      if (!flipping) assert (flip_wait == '0);
      assert (pop_wait <= POP_MAX);
      if (!fifo_head_valid) assert (pop_wait == '0);
    end
  end

  // GRANTS AND COMPLETIONS
  always_comb begin
    if (rst_n) begin
      if (lease_valid) assert (!lease_owner);
      for (int e = 0; e < ENGINES; e++) begin
        if (engine_state[e] != ENG_FREE) begin
          assert (!engine_owner[e]);
          assert (phase == PH_JOB && engine == 2'(e));
        end
      end
      assert (!(older[0][1] && older[1][0]));
      if (waiting[0]) assert (phase == PH_DONE);
      if (waiting[1]) assert (reject_busy);
      assert (6'(fifo_stored) + 6'(fifo_head_valid) <= 6'd16);
      if (!fifo_head_valid) assert (fifo_stored == '0);
    end
  end

  // STAGE TIMING
  always_comb begin
    if (rst_n) begin
      if (phase inside {PH_CHECK, PH_LEASE, PH_ARM}) assert (stage_age == '0);
      if (phase inside {PH_LEASE, PH_JOB}) assert (job_kind <= JOB_EP);
      if (phase == PH_JOB) begin
        assert (stage_age <= JOB_LAST);
        unique case (engine_state[engine])
          ENG_FREE: assert (stage_age == '0);
          ENG_REQUEST: assert (32'(stage_age) == 32'(ready_wait[engine]) + 1);
          default: assert (32'(stage_age) <= 32'(done_wait[engine]) + READY_MAX + 2);
        endcase
      end
      if (phase == PH_TAG) begin
        assert (stage_age <= TAG_LAST);
        assert (stage_age == tag_wait);
      end
      if (phase == PH_FLIP) begin
        assert (stage_age <= FLIP_LAST);
        assert (flipping && stage_age <= flip_wait);
      end
      if (phase == PH_DONE) begin
        assert (waiting[0] == (stage_age != '0));
        assert (32'(stage_age) + 32'(done_left) <= DONE_LAST);
      end
      if (phase == PH_IDLE)
        assert (age <= AGE_MAX);
        else assert (32'(age) <= first_age(phase, job_kind) + 32'(stage_age));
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
    .armed(armed_q[0]),
    .flipping(flipping_q[0]),
    .tag_wait(tag_wait_q[0]),
    .flip_wait(flip_wait_q[0]),
    .pop_wait(pop_wait_q),
    .phase(u_seq.g_slot[0].u_slot.phase_q),
    .job_kind(u_seq.g_slot[0].u_slot.job_q.kind),
    .age(u_seq.g_slot[0].u_slot.u_progress.age_q),
    .lease_valid(u_seq.u_lease.lease_valid_q),
    .lease_owner(u_seq.u_lease.owner_q),
    .engine_state({
      u_seq.u_solve_grant.state_q, u_seq.u_align_grant.state_q, u_seq.u_cap_grant.state_q
    }),
    .engine_owner({
      u_seq.u_solve_grant.owner_q, u_seq.u_align_grant.owner_q, u_seq.u_cap_grant.owner_q
    }),
    .reject_busy(u_seq.reject_busy_q),
    .waiting(u_seq.u_compl.waiting_q),
    .older(u_seq.u_compl.older_q),
    .fifo_stored(u_seq.u_compl.u_fifo.stored_q),
    .fifo_head_valid(u_seq.u_compl.u_fifo.head_valid_q)
);
