// Commit and rollback state of one channel slot, with the slot invariants the induction needs.
module seq_slot_props
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,

    input logic            [2:0] phase,
    input hdp_cmd_t              cmd,
    input hdp_job_t              job,
    input logic            [1:0] shadow_poly,
    input logic            [1:0] shadow_lut,
    input hdp_versions_t         versions,
    input logic                  unverified,
    input hdp_stage_e            unverified_stage,
    input logic                  rollback,
    input logic                  swap_lut,
    input logic                  swap_poly,
    input logic                  lut_wait,
    input logic                  poly_wait,
    input logic           [31:0] timer,
    input logic           [31:0] wait_timeout,

    input logic commit_applied,
    input logic rollback_applied,
    input logic start_rollback,
    input logic verified,
    input logic clearing,
    input logic lease_held,
    input logic engine_owned
);

  localparam logic [2:0] PH_LEASE = 3'd2;
  localparam logic [2:0] PH_JOB = 3'd3;
  localparam logic [2:0] PH_ARM = 3'd4;
  localparam logic [2:0] PH_TAG = 3'd5;
  localparam logic [2:0] PH_FLIP = 3'd6;
  localparam logic [1:0] SHADOW_EMPTY = 2'd0;
  localparam logic [1:0] SHADOW_STAGED = 2'd1;
  localparam logic [1:0] SHADOW_PREVIOUS = 2'd2;

  logic checks_on;
  logic arming;
  logic waiting;
  logic [1:0] unverified_shadow;

  assign checks_on = rst_n;
  assign arming = phase inside {PH_ARM, PH_TAG, PH_FLIP};
  assign waiting = phase inside {PH_LEASE, PH_JOB};
  assign unverified_shadow = (unverified_stage == STAGE_LUT) ? shadow_lut : shadow_poly;

  // BOOKKEEPING
  // A commit is pending from its last flip until the first EP measured on it, a rollback or CLEAR.
  // The version it replaced is kept so that a rollback can be checked against it.
  logic pending_q;
  hdp_versions_t replaced_q;
  logic commit_seen_q;
  logic rollback_seen_q;
  logic swap_lut_seen_q;
  logic swap_poly_seen_q;
  hdp_versions_t versions_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      commit_seen_q <= 1'b0;
      rollback_seen_q <= 1'b0;
    end else begin
      if (commit_applied) begin
        pending_q  <= 1'b1;
        replaced_q <= versions;
      end
      if (verified || rollback_applied || clearing) pending_q <= 1'b0;
      commit_seen_q <= commit_applied;
      rollback_seen_q <= rollback_applied;
    end
    swap_lut_seen_q <= swap_lut;
    swap_poly_seen_q <= swap_poly;
    versions_seen_q <= versions;
  end

  // SHADOW STATE
  always_comb begin
    if (checks_on) begin
      assert (shadow_poly != 2'd3 && shadow_lut != 2'd3);
      assert (!(shadow_poly == SHADOW_STAGED && shadow_lut == SHADOW_STAGED));

      // an unverified commit has the bank it replaced in its shadow and nothing staged beside it
      assert (pending_q == unverified);
      if (unverified) begin
        assert (unverified_stage inside {STAGE_POLY, STAGE_LUT});
        assert (unverified_shadow == SHADOW_PREVIOUS);
        assert (shadow_poly != SHADOW_STAGED && shadow_lut != SHADOW_STAGED);
        if (unverified_stage == STAGE_POLY) begin
          assert (versions.poly == replaced_q.poly + 1'b1 && versions.lut == replaced_q.lut);
        end else begin
          assert (versions.lut == replaced_q.lut + 1'b1 && versions.poly == replaced_q.poly);
        end
      end
    end
  end

  // COMMIT AND ROLLBACK
  always_comb begin
    if (checks_on) begin
      // a commit swaps exactly the staged stage
      if (arming && !rollback) begin
        assert (swap_lut != swap_poly);
        if (swap_lut) assert (shadow_lut == SHADOW_STAGED);
        if (swap_poly) assert (shadow_poly == SHADOW_STAGED);
      end

      // a rollback needs a commit since the last measurement and swaps back exactly its stage
      if (start_rollback) assert (pending_q);
      if (arming && rollback) begin
        assert (pending_q);
        assert (swap_lut == (unverified_stage == STAGE_LUT));
        assert (swap_poly == (unverified_stage == STAGE_POLY));
      end
      if (rollback_applied) begin
        assert (pending_q);
        assert (unverified_shadow == SHADOW_PREVIOUS);
      end

      // the cycle after the last flip
      if (commit_seen_q) begin
        assert (unverified && pending_q);
        if (swap_poly_seen_q) assert (shadow_poly == SHADOW_PREVIOUS);
        if (swap_lut_seen_q) assert (shadow_lut == SHADOW_PREVIOUS);
        assert (versions.poly == versions_seen_q.poly + 8'(swap_poly_seen_q));
        assert (versions.lut == versions_seen_q.lut + 8'(swap_lut_seen_q));
      end
      if (rollback_seen_q) begin
        assert (!unverified && !pending_q);
        if (swap_poly_seen_q) assert (shadow_poly == SHADOW_EMPTY);
        if (swap_lut_seen_q) assert (shadow_lut == SHADOW_EMPTY);
        assert (versions.poly == versions_seen_q.poly - 8'(swap_poly_seen_q));
        assert (versions.lut == versions_seen_q.lut - 8'(swap_lut_seen_q));
      end
    end
  end

  // SLOT INVARIANTS
  always_comb begin
    if (checks_on) begin
      if (engine_owned) assert (phase == PH_JOB);
      if (phase == PH_JOB) assert (lease_held);
      if (phase == PH_LEASE && !(cmd.opcode inside {OP_CAPTURE, OP_VERIFY})) assert (!lease_held);
      if (waiting) begin
        assert (job.channel == CHANNEL_W'(CHANNEL));
        case (cmd.opcode)
          OP_CAPTURE: assert (job.kind == JOB_CAPTURE);
          OP_ALIGN: assert (job.kind == JOB_ALIGN);
          OP_SOLVE: assert (job.kind == JOB_SOLVE && shadow_lut != SHADOW_STAGED);
          OP_LMS: assert (job.kind == JOB_LMS && shadow_poly != SHADOW_STAGED);
          OP_VERIFY: assert (job.kind inside {JOB_CAPTURE, JOB_ALIGN, JOB_EP});
          default: assert (1'b0);
        endcase
      end
      if (arming && !rollback) assert (cmd.opcode == OP_COMMIT);
      if (arming && rollback) assert (cmd.opcode inside {OP_SOLVE, OP_LMS, OP_VERIFY});
      if (phase inside {PH_TAG, PH_FLIP}) begin
        assert (!lut_wait || swap_lut);
        assert (!poly_wait || swap_poly);
      end
      if (phase == PH_TAG) assert (timer <= wait_timeout);
    end
  end

endmodule

bind hdp_seq_slot seq_slot_props #(
    .CHANNEL(CHANNEL)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase_q),
    .cmd(cmd_q),
    .job(job_q),
    .shadow_poly(shadow_poly_q),
    .shadow_lut(shadow_lut_q),
    .versions(versions_q),
    .unverified(unverified_q),
    .unverified_stage(unverified_stage_q),
    .rollback(rollback_q),
    .swap_lut(swap_lut_q),
    .swap_poly(swap_poly_q),
    .lut_wait(lut_wait_q),
    .poly_wait(poly_wait_q),
    .timer(timer_q),
    .wait_timeout(wait_timeout),
    .commit_applied(commit_applied),
    .rollback_applied(rollback_applied),
    .start_rollback(start_rollback),
    .verified(verified),
    .clearing(clearing),
    .lease_held(lease_held),
    .engine_owned(engine_owned)
);
