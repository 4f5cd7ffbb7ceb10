// Round-robin grant of one shared engine to the channel slots, from request to done.
module hdp_seq_engine
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    // from the slots
    input logic     [NUM_CHANNELS-1:0]           slot_req,
    input hdp_job_t [NUM_CHANNELS-1:0]           slot_job,
    input logic     [NUM_CHANNELS-1:0]           slot_verify,
    input logic     [NUM_CHANNELS-1:0][FP_W-1:0] slot_ep_base,
    input logic     [NUM_CHANNELS-1:0][FP_W-1:0] slot_ep_prev,
    input logic     [NUM_CHANNELS-1:0]           slot_ep_prev_valid,
    input logic     [NUM_CHANNELS-1:0]           slot_fault,

    // towards the engine
    output logic                req,
    input  logic                ready,
    output hdp_job_t            job,
    output logic                verify,
    output logic     [FP_W-1:0] ep_base,
    output logic     [FP_W-1:0] ep_prev,
    output logic                ep_prev_valid,
    output logic                abort,
    input  logic                done,

    output logic [NUM_CHANNELS-1:0] owned,   // the slot holds this engine
    output logic [NUM_CHANNELS-1:0] done_to
);

  localparam int unsigned INDEX_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1;

  typedef enum logic [1:0] {
    ENG_FREE,
    ENG_REQUEST,
    ENG_RUN
  } engine_state_e;

  engine_state_e state_q;
  logic [INDEX_W-1:0] owner_q;
  logic pick_valid;
  logic [INDEX_W-1:0] pick;

  hdp_seq_rr #(
      .N(NUM_CHANNELS)
  ) u_rr (
      .req  (slot_req),
      .last (owner_q),
      .valid(pick_valid),
      .index(pick)
  );

  // GRANT
  // A request once raised is held until the engine accepts it, also when the channel faults
  // meanwhile, and the accepted job is then aborted. The engines never see a withdrawn request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ENG_FREE;
      owner_q <= '0;
    end else begin
      unique case (state_q)
        ENG_FREE: begin
          if (pick_valid) begin
            state_q <= ENG_REQUEST;
            owner_q <= pick;
          end
        end
        ENG_REQUEST: begin
          if (ready) state_q <= ENG_RUN;
        end
        ENG_RUN: begin
          if (done) state_q <= ENG_FREE;
        end
        default: state_q <= ENG_FREE;
      endcase
    end
  end

  // JOB FIELDS OF THE OWNER
  assign req = (state_q == ENG_REQUEST);
  assign job = slot_job[owner_q];
  assign verify = slot_verify[owner_q];
  assign ep_base = slot_ep_base[owner_q];
  assign ep_prev = slot_ep_prev[owner_q];
  assign ep_prev_valid = slot_ep_prev_valid[owner_q];
  assign abort = (state_q == ENG_RUN) && slot_fault[owner_q];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_owner
    assign owned[c]   = (state_q != ENG_FREE) && (owner_q == INDEX_W'(c));
    assign done_to[c] = (state_q == ENG_RUN) && done && (owner_q == INDEX_W'(c));
  end

endmodule
