// Dispatch checks of one channel's command and the first step it takes.
module hdp_seq_check
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 2
) (
    /* verilator lint_off UNUSEDSIGNAL */  // tag and channel only go into the slot's record
    input hdp_cmd_t cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input hdp_chan_state_e state,
    input logic converged,
    input logic poly_staged,
    input logic lut_staged,
    input logic capture_valid,
    input logic capture_aligned,
    input logic stale,  // capture versions differ from the active ones
    input logic lease_held,
    input logic capture_known,  // a CAPTURE passed its checks, for VERIFY
    input hdp_trig_e capture_trig,
    input logic [CAP_LEN_W-1:0] capture_len,
    input logic align_known,
    input hdp_pairing_t pairing,  // copy taken at dispatch, terms at or above CROSS_TERMS zero
    input logic wide,  // the channel is the even lane of a wide pair

    output logic        finish,     // complete with status, no further step
    output hdp_status_e status,
    output logic        lease,      // wait for the capture buffer lease first
    output logic        job,        // request the engine job at once
    output logic        arm,        // arm a commit
    output hdp_job_t    job_fields
);

  localparam logic [CAP_LEN_W-1:0] LEN_MIN = CAP_LEN_W'(CAP_LEN_MIN);
  localparam logic [CAP_LEN_W-1:0] LEN_MAX = CAP_LEN_W'(cap_len_max(CROSS_TERMS));
  localparam logic [6:0] WIN_MAX = 7'(ALIGN_WIN_MAX);
  localparam logic [5:0] MU_EXPONENT_MIN = 6'(LMS_MU_EXP_MIN);
  localparam logic [5:0] MU_EXPONENT_MAX = 6'(LMS_MU_EXP_MAX);
  localparam logic [XTERM_DELAY_W-1:0] DELAY_MAX = XTERM_DELAY_W'(MEMORY_DEPTH - 1);
  localparam logic signed [XTERM_OFFSET_W-1:0] OFFSET_LEAD = -XTERM_OFFSET_W'(XTERM_LEAD);
  localparam int TERMS = int'(CROSS_TERMS);  // signed, so lint accepts a build without terms

  // COMMAND FIELDS
  hdp_opcode_e opcode;
  logic [CAP_LEN_W-1:0] arg_len;
  logic [6:0] arg_win;
  hdp_stage_e arg_stage;
  logic [5:0] arg_exponent;
  logic [7:0] arg_sweeps;
  logic [1:0] arg_at;
  logic in_fault;
  logic field_bad;

  assign opcode = cmd.opcode;
  assign arg_len = cmd.arg[CAP_LEN_W-1:0];
  assign arg_win = cmd.arg[6:0];
  assign arg_stage = hdp_stage_e'(cmd.arg[1:0]);
  assign arg_exponent = cmd.arg[13:8];
  assign arg_sweeps = cmd.param[7:0];
  assign arg_at = cmd.arg[1:0];
  assign in_fault = (state == CH_FAULT);

  // PAIRING OF A SOLVE
  logic pairing_bad;

  always_comb begin
    pairing_bad = 1'b0;
    for (int term = 0; term < TERMS; term++) begin
      if (pairing[term].enable) begin
        if (pairing[term].delay > DELAY_MAX) pairing_bad = 1'b1;
        if (pairing[term].offset < OFFSET_LEAD || pairing[term].offset == '0) pairing_bad = 1'b1;
        for (int other = 0; other < term; other++) begin
          if (pairing[other].enable && pairing[other].delay == pairing[term].delay &&
              pairing[other].offset == pairing[term].offset) begin
            pairing_bad = 1'b1;
          end
        end
      end
    end
  end

  // FIELD RANGES
  always_comb begin
    unique case (opcode)
      OP_CAPTURE: field_bad = (arg_len < LEN_MIN) || (arg_len > LEN_MAX) || (wide && arg_len[0]);
      OP_ALIGN: field_bad = (arg_win == '0) || (arg_win > WIN_MAX);
      OP_SOLVE: field_bad = (arg_stage != STAGE_POLY) || (arg_exponent == '0) || pairing_bad;
      OP_LMS:
      field_bad = (arg_stage != STAGE_LUT) || (arg_exponent < MU_EXPONENT_MIN) ||
          (arg_exponent > MU_EXPONENT_MAX) || (arg_sweeps == '0);
      OP_COMMIT: field_bad = (arg_at == 2'd3);
      OP_VERIFY, OP_STATUS, OP_CLEAR: field_bad = 1'b0;
      default: field_bad = 1'b1;
    endcase
  end

  // CHECKS IN SPECIFICATION ORDER
  always_comb begin
    finish = 1'b1;
    status = ST_OK;
    lease = 1'b0;
    job = 1'b0;
    arm = 1'b0;
    job_fields = '{
        kind: JOB_CAPTURE,
        channel: CHANNEL_W'(CHANNEL),
        len: arg_len,
        trig: hdp_trig_e'(cmd.param[0]),
        win: arg_win,
        mode: hdp_solve_mode_e'(cmd.arg[4]),
        exponent: arg_exponent,
        sweeps: '0,
        pairing: PAIRING_NONE
    };

    if (field_bad) begin
      status = ST_BAD_COMMAND;
    end else if (in_fault && !(opcode inside {OP_STATUS, OP_CLEAR})) begin
      status = ST_FAULT;
    end else begin
      unique case (opcode)
        OP_CAPTURE: begin
          finish = 1'b0;
          lease  = 1'b1;
        end
        OP_ALIGN: begin
          job_fields.kind = JOB_ALIGN;
          job_fields.len  = capture_len;
          if (!capture_valid) begin
            status = ST_NO_CAPTURE;
          end else begin
            finish = 1'b0;
            lease = !lease_held;
            job = lease_held;
          end
        end
        OP_SOLVE: begin
          job_fields.kind = JOB_SOLVE;
          job_fields.len = capture_len;
          job_fields.pairing = pairing;
          if (!(state inside {CH_IDLE, CH_POLY}) || lut_staged) begin
            status = ST_STATE;
          end else if (!capture_valid) begin
            status = ST_NO_CAPTURE;
          end else if (!capture_aligned) begin
            status = ST_NOT_ALIGNED;
          end else if (stale) begin
            status = ST_STALE_CAPTURE;
          end else begin
            finish = 1'b0;
            lease = !lease_held;
            job = lease_held;
          end
        end
        OP_LMS: begin
          job_fields.kind = JOB_LMS;
          job_fields.len = capture_len;
          job_fields.sweeps = arg_sweeps;
          if (state == CH_IDLE || (state == CH_POLY && !converged)) begin
            status = ST_NOT_CONVERGED;
          end else if (poly_staged) begin
            status = ST_STATE;
          end else if (!capture_valid) begin
            status = ST_NO_CAPTURE;
          end else if (!capture_aligned) begin
            status = ST_NOT_ALIGNED;
          end else if (stale) begin
            status = ST_STALE_CAPTURE;
          end else begin
            finish = 1'b0;
            lease = !lease_held;
            job = lease_held;
          end
        end
        OP_COMMIT: begin
          if (!poly_staged && !lut_staged) begin
            status = ST_NOTHING_STAGED;
          end else begin
            finish = 1'b0;
            arm = 1'b1;
          end
        end
        OP_VERIFY: begin
          job_fields.len  = capture_len;
          job_fields.trig = capture_trig;
          if (!(state inside {CH_POLY, CH_TABLE, CH_TRACKING})) begin
            status = ST_STATE;
          end else if (!capture_known) begin
            status = ST_NO_CAPTURE;
          end else if (!align_known) begin
            status = ST_NOT_ALIGNED;
          end else begin
            finish = 1'b0;
            lease  = 1'b1;
          end
        end
        default: ;  // STATUS and CLEAR complete at once
      endcase
    end
  end

endmodule
