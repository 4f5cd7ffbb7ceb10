// Capture sequencing: receiver switch, settling, trigger and the cycle-indexed window.
module hdp_cap_ctrl
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CROSS_TERMS = 2
) (
    input logic clk,
    input logic rst_n,

    // job
    input  logic                        job_req,
    input  logic        [CHANNEL_W-1:0] job_channel,
    input  logic        [CAP_LEN_W-1:0] job_len,
    input  hdp_trig_e                   job_trig,
    input  logic                        job_abort,
    output logic                        job_ready,
    output logic                        job_done,
    output hdp_status_e                 job_status,
    output logic                        job_busy,

    // configuration
    input logic [NUM_CHANNELS-1:0][15:0] loop_delay,
    input logic [NUM_CHANNELS-1:0][15:0] settle,
    input logic [            31:0]       wait_timeout,

    // inputs watched during the window
    input logic [NUM_CHANNELS-1:0] tap_tdd,
    input logic [NUM_CHANNELS-1:0] plim_trip,
    input logic [   CHANNEL_W-1:0] obs_tdest,
    input logic                    obs_tvalid,

    // receiver switch
    output logic [CHANNEL_W-1:0] orx_sel,
    output logic                 orx_en,

    // write requests of this cycle
    output logic [NUM_CHANNELS-1:0] grant,
    output logic                    ref_write,
    output logic [  CAP_ADDR_W-1:0] ref_addr,
    output logic                    obs_write,
    output logic [  CAP_ADDR_W-1:0] obs_addr,

    // buffer state
    output logic                 buf_valid,
    output logic [CHANNEL_W-1:0] buf_channel,
    output logic [CAP_LEN_W-1:0] buf_len,
    output logic [          7:0] buf_seq
);

  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_SETTLE,
    CAP_TRIGGER,
    CAP_RECORD
  } cap_state_e;

  localparam int unsigned COUNT_W = CAP_ADDR_W + 1;
  localparam int unsigned MARGIN = cap_margin(CROSS_TERMS);

  cap_state_e state_q;
  hdp_trig_e trig_q;
  logic [COUNT_W-1:0] words_q;  // W = len + MARGIN
  logic [15:0] settle_count_q;
  logic [31:0] wait_count_q;
  logic [COUNT_W-1:0] ref_count_q;
  logic [COUNT_W-1:0] obs_count_q;
  logic [15:0] obs_delay_q;

  logic accept;
  logic switch_needed;
  logic chan_tdd;
  logic chan_trip;
  logic trigger_hit;
  logic timeout_hit;
  logic start;
  logic recording;
  logic ref_active;
  logic obs_active;
  logic [COUNT_W-1:0] ref_index;
  logic [COUNT_W-1:0] obs_index;
  logic [15:0] obs_delay_now;
  logic [15:0] chan_delay;
  logic [15:0] chan_settle;
  logic tag_match;
  logic window_fault;
  logic last_word;
  logic [NUM_CHANNELS-1:0] chan_select;

  // DECODE
  assign job_ready = (state_q == CAP_IDLE);
  assign job_busy = (state_q != CAP_IDLE);
  assign accept = job_req && job_ready;
  assign switch_needed = !(orx_en && orx_sel == job_channel);

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_select
    assign chan_select[ch] = (buf_channel == CHANNEL_W'(ch));
  end

  assign chan_tdd  = |(tap_tdd & chan_select);
  assign chan_trip = |(plim_trip & chan_select);
  always_comb begin
    chan_delay  = '0;
    chan_settle = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (chan_select[ch]) chan_delay = loop_delay[ch];
      if (job_channel == CHANNEL_W'(ch)) chan_settle = settle[ch];
    end
  end

  assign tag_match = obs_tvalid && (obs_tdest == buf_channel);
  assign grant = job_busy ? chan_select : '0;

  // TRIGGER
  assign timeout_hit = (trig_q == TRIG_TDD_ON) && (wait_count_q >= wait_timeout);
  assign trigger_hit = (state_q == CAP_TRIGGER) && !timeout_hit &&
                       ((trig_q == TRIG_NOW) || chan_tdd);
  assign start = trigger_hit && !job_abort && !chan_trip;

  // WINDOW COUNTERS
  assign recording = start || (state_q == CAP_RECORD);
  assign ref_index = start ? '0 : ref_count_q;
  assign obs_index = start ? '0 : obs_count_q;
  assign obs_delay_now = start ? chan_delay : obs_delay_q;
  assign ref_active = recording && (ref_index < words_q);
  assign obs_active = recording && (obs_delay_now == '0) && (obs_index < words_q);
  assign last_word = obs_active && (obs_index == words_q - 1'b1);

  assign window_fault = (ref_active && !chan_tdd) || (obs_active && !tag_match);

  assign ref_write = ref_active;
  assign ref_addr = ref_index[CAP_ADDR_W-1:0];
  assign obs_write = obs_active && tag_match;
  assign obs_addr = obs_index[CAP_ADDR_W-1:0];

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CAP_IDLE;
      trig_q <= TRIG_NOW;
      words_q <= '0;
      settle_count_q <= '0;
      wait_count_q <= '0;
      ref_count_q <= '0;
      obs_count_q <= '0;
      obs_delay_q <= '0;
      orx_sel <= '0;
      orx_en <= 1'b0;
      job_done <= 1'b0;
      job_status <= ST_OK;
      buf_valid <= 1'b0;
      buf_channel <= '0;
      buf_len <= '0;
      buf_seq <= '0;
    end else begin
      job_done <= 1'b0;

      if (recording) begin
        ref_count_q <= ref_index + COUNT_W'(ref_active);
        obs_count_q <= obs_index + COUNT_W'(obs_active);
        obs_delay_q <= obs_delay_now - 16'(obs_delay_now != '0);
      end

      case (state_q)
        CAP_IDLE: begin
          if (accept) begin
            buf_valid <= 1'b0;
            buf_channel <= job_channel;
            buf_len <= job_len;
            buf_seq <= buf_seq + 1'b1;
            trig_q <= job_trig;
            words_q <= job_len + COUNT_W'(MARGIN);
            wait_count_q <= '0;
            settle_count_q <= chan_settle;
            if (switch_needed) begin
              orx_sel <= job_channel;
              orx_en  <= 1'b1;
              state_q <= (chan_settle == '0) ? CAP_TRIGGER : CAP_SETTLE;
            end else begin
              state_q <= CAP_TRIGGER;
            end
          end
        end

        CAP_SETTLE: begin
          settle_count_q <= settle_count_q - 1'b1;
          if (settle_count_q == 16'd1) state_q <= CAP_TRIGGER;
        end

        CAP_TRIGGER: begin
          wait_count_q <= wait_count_q + 1'b1;
          if (start) state_q <= CAP_RECORD;
        end

        CAP_RECORD: ;

        default: state_q <= CAP_IDLE;
      endcase

      // Completion, in order of precedence
      // A capture that ends while the receiver settles switches it off, so the next capture of the
      // same channel settles again.
      if (job_busy) begin
        if (job_abort) begin
          state_q <= CAP_IDLE;
          job_done <= 1'b1;
          job_status <= ST_FAULT;
          if (state_q == CAP_SETTLE) orx_en <= 1'b0;
        end else if (chan_trip || (recording && window_fault)) begin
          state_q <= CAP_IDLE;
          job_done <= 1'b1;
          job_status <= ST_CAPTURE_ABORT;
          if (state_q == CAP_SETTLE) orx_en <= 1'b0;
        end else if (state_q == CAP_TRIGGER && timeout_hit) begin
          state_q <= CAP_IDLE;
          job_done <= 1'b1;
          job_status <= ST_TIMEOUT;
        end else if (last_word) begin
          state_q <= CAP_IDLE;
          job_done <= 1'b1;
          job_status <= ST_OK;
          buf_valid <= 1'b1;
        end
      end
    end
  end

endmodule
