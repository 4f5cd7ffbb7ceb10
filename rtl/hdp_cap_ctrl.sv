// Capture sequencing: receiver switch, settling, trigger and the sample-indexed window.
module hdp_cap_ctrl
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned WIDE_MODE = 0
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
    /* verilator lint_off UNUSEDSIGNAL */  // read only in a build with wide mode
    input logic [NUM_CHANNELS-1:0]       chan_wide,
    input logic [NUM_CHANNELS-1:0]       flush,
    /* verilator lint_on UNUSEDSIGNAL */

    // inputs watched during the window
    input logic [NUM_CHANNELS-1:0] tap_tdd,
    input logic [NUM_CHANNELS-1:0] plim_trip,
    input logic [   CHANNEL_W-1:0] obs_tdest,
    input logic                    obs_tvalid,

    // receiver switch
    output logic [CHANNEL_W-1:0] orx_sel,
    output logic                 orx_en,
    output logic                 orx_wide,

    // write requests of this cycle
    output logic [NUM_CHANNELS-1:0] grant,
    output logic                    ref_write,
    output logic [  CAP_ADDR_W-1:0] ref_addr,
    output logic                    obs_write,
    output logic [  CAP_ADDR_W-1:0] obs_addr,
    output logic                    obs_write_odd,  // second sample of a wide beat
    output logic [  CAP_ADDR_W-1:0] obs_odd_addr,
    output logic                    wide,           // two samples per beat
    output logic                    obs_swap,       // window starts in the high half of a beat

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
  logic [15:0] obs_delay_q;  // beats in wide mode
  logic wide_q;
  logic swap_q;
  logic flushed_q;  // the selected pair changed mode since the last switch
  logic enable_pending_q;  // orx_en rises after its low cycle

  logic accept;
  logic switch_needed;
  logic wide_switch;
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
  logic [15:0] chan_delay_beats;
  logic job_wide;
  logic sel_flush;
  logic swap_now;
  logic obs_in_window;
  logic [COUNT_W-1:0] index_step;
  logic [COUNT_W-1:0] obs_last;
  logic [CAP_ADDR_W-1:0] obs_odd_index;
  logic tag_match;
  logic window_fault;
  logic last_word;
  logic [NUM_CHANNELS-1:0] chan_select;

  // DECODE
  assign job_ready = (state_q == CAP_IDLE);
  assign job_busy = (state_q != CAP_IDLE);
  assign accept = job_req && job_ready;
  assign switch_needed = !(orx_en && orx_sel == job_channel && orx_wide == job_wide && !flushed_q &&
                           !sel_flush);

  // A switch into, out of or between wide positions, or after a mode change, holds orx_en low for one
  // cycle while the receiver changes rate. A switch between two narrow positions keeps the release
  // timing, with orx_en high from the cycle after acceptance.
  assign wide_switch = switch_needed && (orx_wide || job_wide || flushed_q || sel_flush);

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

  // WIDE MODE SELECT
  if (WIDE_MODE != 0) begin : g_wide
    always_comb begin
      job_wide  = 1'b0;
      sel_flush = 1'b0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (job_channel == CHANNEL_W'(ch)) job_wide = chan_wide[ch];
        if (orx_sel == CHANNEL_W'(ch)) sel_flush = flush[ch];
      end
    end
  end else begin : g_narrow
    assign job_wide  = 1'b0;
    assign sel_flush = 1'b0;
  end

  assign tag_match = obs_tvalid && (obs_tdest == buf_channel);
  assign grant = job_busy ? chan_select : '0;

  // TRIGGER
  assign timeout_hit = (trig_q == TRIG_TDD_ON) && (wait_count_q >= wait_timeout);
  assign trigger_hit = (state_q == CAP_TRIGGER) && !timeout_hit &&
                       ((trig_q == TRIG_NOW) || chan_tdd);
  assign start = trigger_hit && !job_abort && !chan_trip;

  // WINDOW COUNTERS
  // The counters hold sample indices and step by two in wide mode. An odd loop delay there leaves
  // the window one sample into a beat, so the observation runs one beat past the reference.
  assign index_step = wide_q ? COUNT_W'(2) : COUNT_W'(1);
  assign chan_delay_beats = wide_q ? {1'b0, chan_delay[15:1]} : chan_delay;
  assign recording = start || (state_q == CAP_RECORD);
  assign ref_index = start ? '0 : ref_count_q;
  assign obs_index = start ? '0 : obs_count_q;
  assign obs_delay_now = start ? chan_delay_beats : obs_delay_q;
  assign swap_now = start ? (wide_q && chan_delay[0]) : swap_q;
  assign obs_in_window = obs_index < words_q;
  assign obs_last = swap_now ? words_q : words_q - index_step;
  assign ref_active = recording && (ref_index < words_q);
  assign obs_active = recording && (obs_delay_now == '0) &&
                      (obs_in_window || (swap_now && obs_index == words_q));
  assign last_word = obs_active && (obs_index == obs_last);

  assign window_fault = (ref_active && !chan_tdd) || (obs_active && !tag_match);

  assign ref_write = ref_active;
  assign ref_addr = ref_index[CAP_ADDR_W-1:0];
  assign obs_write = obs_active && tag_match && obs_in_window;
  assign obs_addr = obs_index[CAP_ADDR_W-1:0];

  // The high half of beat j is sample 2j after a swap and its low half sample 2j - 1. The index is
  // formed from the counter alone, because start arrives late. No odd word is written in the first
  // beat of a swapped window, so 1 serves for every start.
  assign obs_odd_index = start ? CAP_ADDR_W'(1) :
                         swap_q ? obs_count_q[CAP_ADDR_W-1:0] - 1'b1 : obs_count_q[CAP_ADDR_W-1:0] + 1'b1;
  assign obs_write_odd = obs_active && tag_match && wide_q && !(swap_now && obs_index == '0);
  assign obs_odd_addr = obs_odd_index;
  assign wide = wide_q;
  assign obs_swap = swap_now;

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
      wide_q <= 1'b0;
      swap_q <= 1'b0;
      flushed_q <= 1'b0;
      enable_pending_q <= 1'b0;
      orx_sel <= '0;
      orx_en <= 1'b0;
      orx_wide <= 1'b0;
      job_done <= 1'b0;
      job_status <= ST_OK;
      buf_valid <= 1'b0;
      buf_channel <= '0;
      buf_len <= '0;
      buf_seq <= '0;
    end else begin
      job_done <= 1'b0;

      if (sel_flush) flushed_q <= 1'b1;

      if (recording) begin
        ref_count_q <= ref_index + (ref_active ? index_step : '0);
        obs_count_q <= obs_index + (obs_active ? index_step : '0);
        obs_delay_q <= obs_delay_now - 16'(obs_delay_now != '0);
        swap_q <= swap_now;
      end

      case (state_q)
        CAP_IDLE: begin
          if (accept) begin
            buf_valid <= 1'b0;
            buf_channel <= job_channel;
            buf_len <= job_len;
            buf_seq <= buf_seq + 1'b1;
            trig_q <= job_trig;
            wide_q <= job_wide;
            swap_q <= 1'b0;
            // The sequencer refuses an odd length in wide mode. One that got through would still
            // end on a whole beat, because it is rounded up here.
            words_q <= job_len + COUNT_W'(MARGIN) + COUNT_W'(job_wide && job_len[0]);
            wait_count_q <= '0;
            settle_count_q <= chan_settle;
            if (wide_switch) begin
              orx_sel <= job_channel;
              orx_en <= 1'b0;
              orx_wide <= job_wide;
              flushed_q <= 1'b0;
              enable_pending_q <= 1'b1;
              state_q <= CAP_SETTLE;
            end else if (switch_needed) begin
              orx_sel <= job_channel;
              orx_en <= 1'b1;
              orx_wide <= job_wide;
              flushed_q <= 1'b0;
              state_q <= (chan_settle == '0) ? CAP_TRIGGER : CAP_SETTLE;
            end else begin
              state_q <= CAP_TRIGGER;
            end
          end
        end

        CAP_SETTLE: begin
          if (enable_pending_q) begin
            orx_en <= 1'b1;
            enable_pending_q <= 1'b0;
            if (settle_count_q == '0) state_q <= CAP_TRIGGER;
          end else begin
            settle_count_q <= settle_count_q - 1'b1;
            if (settle_count_q == 16'd1) state_q <= CAP_TRIGGER;
          end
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
