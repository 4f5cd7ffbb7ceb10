// Register map: global and channel registers, command push and completion pop.
module hdp_regs_file
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES = 32,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned WIDE_MODE = 0
) (
    input logic clk,
    input logic rst_n,

    // register access, in the cycle the transfer starts
    input  logic               access,
    input  logic               write,
    input  logic [PADDR_W-1:0] addr,
    input  logic [       31:0] wdata,
    output logic [       31:0] rdata,
    output logic               err,

    // configuration and counters
    output hdp_glob_cfg_t                          glob,
    output hdp_chan_cfg_t [NUM_CHANNELS-1:0]       chan,
    input  logic          [NUM_CHANNELS-1:0][31:0] meter_in,
    input  logic          [NUM_CHANNELS-1:0][31:0] meter_out,
    input  logic          [NUM_CHANNELS-1:0][31:0] sat_count,
    input  logic          [NUM_CHANNELS-1:0][31:0] cfr_skipped,

    // command queue and completions
    output logic                                push,
    output hdp_cmd_t                            push_cmd,
    input  logic                                queue_full,
    input  logic             [             4:0] queue_count,
    output logic                                compl_pop,
    input  logic                                compl_valid,
    input  hdp_compl_t                          compl,
    input  logic             [             4:0] compl_count,
    input  logic             [NUM_CHANNELS-1:0] snapshot,
    input  hdp_chan_status_t [NUM_CHANNELS-1:0] status,
    input  logic             [NUM_CHANNELS-1:0] poly_staged,
    input  logic             [NUM_CHANNELS-1:0] lut_staged,
    input  logic             [NUM_CHANNELS-1:0] commit_armed,
    input  logic             [NUM_CHANNELS-1:0] lease_held,
    input  logic             [NUM_CHANNELS-1:0] capture_valid,
    input  logic             [NUM_CHANNELS-1:0] capture_aligned,
    input  logic             [NUM_CHANNELS-1:0] solve_pending,

    // CFR pulse indirect port
    output logic                    pulse_valid,
    output logic    [CHANNEL_W-1:0] pulse_channel,
    output logic                    pulse_stage,
    output logic    [CFR_TAP_W-1:0] pulse_tap,
    output hdp_iq_t                 pulse_data,

    // interrupt registers
    output logic             overflow_event,
    output logic             irq_status_write,
    output logic             irq_enable_write,
    input  logic [IRQ_W-1:0] irq_status,
    input  logic [IRQ_W-1:0] irq_enable,

    // wide mode
    input  logic [NUM_CHANNELS-1:0] chan_idle,    // IDLE with nothing queued or running
    output logic                    wide_err,     // refused WIDE_MODE or odd-lane write
    output logic [NUM_CHANNELS-1:0] mode_change,  // a cycle before flush
    output logic [NUM_CHANNELS-1:0] wide,
    output logic [NUM_CHANNELS-1:0] flush
);

  localparam logic [CFR_TAP_W-1:0] TAP_LAST = CFR_TAP_W'(CFR_TAPS - 1);
  localparam logic [CFR_WIN_W-1:0] WINDOW_MAX = CFR_WIN_W'(CFR_WIN_MAX);
  localparam logic [CAP_LEN_W-1:0] CORR_LEN_MIN = CAP_LEN_W'(CAP_LEN_MIN);
  localparam logic [CAP_LEN_W-1:0] CORR_LEN_MAX = CAP_LEN_W'(cap_len_max(CROSS_TERMS));
  localparam int unsigned WIDE = wide_built(WIDE_MODE, NUM_CHANNELS);
  localparam logic [31:0] BUILD_VALUE = {
    7'd0,
    1'(WIDE),
    1'b0,
    3'(CROSS_TERMS),
    1'b0,
    7'(LUT_NODES),
    4'(MEMORY_DEPTH),
    4'(POLY_ORDER),
    4'(NUM_CHANNELS)
  };
  localparam logic [15:0] SETTLE_RESET = 16'd256;
  localparam logic [15:0] CFR_THRESHOLD_RESET = 16'h8000;
  localparam logic [CFR_WIN_W-1:0] CFR_WINDOW_RESET = CFR_WIN_W'(4);
  localparam logic [31:0] WAIT_TIMEOUT_RESET = 32'h0010_0000;
  localparam logic [31:0] LEASE_TIMEOUT_RESET = 32'h0001_0000;
  localparam logic [CAP_LEN_W-1:0] CORR_LEN_RESET = CAP_LEN_W'(256);
  localparam logic [FP_W-1:0] CONV_THRESHOLD_RESET = 32'h3A80_0000;
  localparam logic [FP_W-1:0] SINGULAR_THRESHOLD_RESET = 32'h3780_0000;
  localparam logic [FP_W-1:0] VERIFY_MARGIN_RESET = 32'h3F60_0000;
  localparam logic [FP_W-1:0] VERIFY_FLOOR_RESET = 32'h33D6_BF95;
  localparam logic [SAMPLE_W-1:0] EP_PEAK_RESET = 16'h2E00;
  localparam logic [FP_W-1:0] ALIGN_MIN_PEAK_RESET = 32'h3F00_0000;
  localparam int TERMS = int'(CROSS_TERMS);  // signed, so lint accepts a build without terms

  // FIELD LIMITS
  function automatic logic [CFR_WIN_W-1:0] window_field(input logic [CFR_WIN_W-1:0] value);
    if (value == '0) return CFR_WIN_W'(1);
    if (value > WINDOW_MAX) return WINDOW_MAX;
    return value;
  endfunction

  function automatic logic [CAP_LEN_W-1:0] corr_len_field(input logic [CAP_LEN_W-1:0] value);
    if (value < CORR_LEN_MIN) return CORR_LEN_MIN;
    if (value > CORR_LEN_MAX) return CORR_LEN_MAX;
    return value;
  endfunction

  function automatic logic [CFR_TAP_W-1:0] tap_field(input logic [CFR_TAP_W-1:0] value);
    return (value > TAP_LAST) ? '0 : value;
  endfunction

  // ADDRESS DECODE
  logic [PADDR_W-1:0] reg_addr;
  logic wr;
  logic rd;
  logic global_hit;
  logic chan_region;
  logic [3:0] chan_block;
  logic [CHANNEL_W-1:0] chan_index;
  logic [5:0] chan_reg;
  logic chan_built;
  logic settings_reg;  // writable channel register

  assign reg_addr = {addr[PADDR_W-1:2], 2'b00};
  assign wr = access && write;
  assign rd = access && !write;
  assign global_hit = (addr[PADDR_W-1:8] == '0);
  assign chan_region = (addr[PADDR_W-1:10] == '0) && (addr[9:8] inside {2'b01, 2'b10});
  assign chan_block = addr[9:6];
  assign chan_index = CHANNEL_W'(chan_block - 4'd4);
  assign chan_reg = {addr[5:2], 2'b00};
  assign settings_reg = chan_reg inside {CH_LOOP_DELAY, CH_SETTLE, CH_CFR_THRESHOLD, CH_CFR_WINDOW,
      CH_PULSE_ADDR, CH_PULSE_DATA, CH_PLIM_THRESHOLD, CH_PLIM_CONFIG};

  always_comb begin
    chan_built = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (chan_index == CHANNEL_W'(c)) chan_built = 1'b1;
    end
  end

  // WIDE MODE
  logic wide_wr;
  logic wide_refused;
  logic [31:0] wide_rdata;
  logic [NUM_CHANNELS-1:0] odd_locked;  // odd lane of a wide pair

  assign wide_wr = wr && reg_addr == REG_WIDE_MODE;

  if (WIDE != 0) begin : g_wide
    localparam int unsigned PAIRS = NUM_CHANNELS / LANES;

    logic [PAIRS-1:0] pair_wide_q;
    logic [PAIRS-1:0] pair_change_q;
    logic [PAIRS-1:0] pair_flush_q;
    logic [PAIRS-1:0] pair_idle;
    logic [PAIRS-1:0] changing;

    for (genvar k = 0; k < PAIRS; k++) begin : g_pair
      assign pair_idle[k] = chan_idle[LANES*k] && chan_idle[LANES*k+1];
      assign wide[LANES*k] = pair_wide_q[k];
      assign wide[LANES*k+1] = pair_wide_q[k];
      assign flush[LANES*k] = pair_flush_q[k];
      assign flush[LANES*k+1] = pair_flush_q[k];
      assign mode_change[LANES*k] = pair_change_q[k];
      assign mode_change[LANES*k+1] = pair_change_q[k];
      assign odd_locked[LANES*k] = 1'b0;
      assign odd_locked[LANES*k+1] = pair_wide_q[k];
    end

    // a channel without a partner stays narrow
    for (genvar c = LANES * PAIRS; c < NUM_CHANNELS; c++) begin : g_single
      assign wide[c] = 1'b0;
      assign flush[c] = 1'b0;
      assign mode_change[c] = 1'b0;
      assign odd_locked[c] = 1'b0;
    end

    assign changing = wdata[PAIRS-1:0] ^ pair_wide_q;
    assign wide_refused = wide_wr && |(changing & ~pair_idle);

    // The change is decided in the address phase and applied at the end of the access phase, so
    // the new mode and the flush both start in the cycle after the access phase.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pair_wide_q   <= '0;
        pair_change_q <= '0;
        pair_flush_q  <= '0;
      end else begin
        pair_change_q <= (wide_wr && !wide_refused) ? changing : '0;
        pair_wide_q   <= pair_wide_q ^ pair_change_q;
        pair_flush_q  <= pair_change_q;
      end
    end

    assign wide_rdata = 32'(pair_wide_q);
  end else begin : g_narrow
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wide;
    assign unused_wide = ^{chan_idle, wide_wr};
    /* verilator lint_on UNUSEDSIGNAL */

    assign wide = '0;
    assign flush = '0;
    assign mode_change = '0;
    assign odd_locked = '0;
    assign wide_refused = 1'b0;
    assign wide_rdata = '0;
  end

  // PAIRING DECODE
  // 0x080 to 0x09C, one word per channel field whether built or not
  localparam bit PAIRING_BUILT = (CROSS_TERMS > 0);

  logic pairing_hit;
  logic [CHANNEL_W-1:0] pairing_index;
  logic pairing_locked;
  logic pairing_refused;
  hdp_pairing_t pairing_written;

  assign pairing_hit = PAIRING_BUILT && global_hit && (addr[7:5] == REG_PAIRING_BASE[7:5]);
  assign pairing_index = addr[2+:CHANNEL_W];
  assign pairing_written = word_to_pairing(wdata);

  always_comb begin
    pairing_locked = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (pairing_index == CHANNEL_W'(c)) pairing_locked = solve_pending[c] || odd_locked[c];
    end
  end

  assign pairing_refused = wr && pairing_hit && pairing_locked;

  // GLOBAL REGISTERS
  logic [31:0] word0_q;
  logic overflow_q;
  logic push_refused;

  assign push_refused = wr && reg_addr == REG_CMD_WORD1 && queue_full;
  assign overflow_event = push_refused;
  assign irq_status_write = wr && reg_addr == REG_IRQ_STATUS;
  assign irq_enable_write = wr && reg_addr == REG_IRQ_ENABLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word0_q <= '0;
      overflow_q <= 1'b0;
      push <= 1'b0;
      compl_pop <= 1'b0;
      glob <= '{
          conv_threshold: CONV_THRESHOLD_RESET,
          singular_threshold: SINGULAR_THRESHOLD_RESET,
          verify_margin: VERIFY_MARGIN_RESET,
          verify_floor: VERIFY_FLOOR_RESET,
          ep_peak: EP_PEAK_RESET,
          align_min_peak: ALIGN_MIN_PEAK_RESET,
          wait_timeout: WAIT_TIMEOUT_RESET,
          lease_timeout: LEASE_TIMEOUT_RESET,
          align_corr_len: CORR_LEN_RESET
      };
    end else begin
      push <= wr && reg_addr == REG_CMD_WORD1 && !queue_full;
      compl_pop <= rd && reg_addr == REG_COMPLETION && compl_valid;

      if (wr) begin
        unique case (reg_addr)
          REG_CMD_WORD0: word0_q <= wdata;
          REG_CONV_THRESHOLD: glob.conv_threshold <= wdata;
          REG_SINGULAR_THRESHOLD: glob.singular_threshold <= wdata;
          REG_VERIFY_MARGIN: glob.verify_margin <= wdata;
          REG_VERIFY_FLOOR: glob.verify_floor <= wdata;
          REG_EP_PEAK: glob.ep_peak <= wdata[SAMPLE_W-1:0];
          REG_WAIT_TIMEOUT: glob.wait_timeout <= wdata;
          REG_LEASE_TIMEOUT: glob.lease_timeout <= wdata;
          REG_ALIGN_CORR_LEN: glob.align_corr_len <= corr_len_field(wdata[CAP_LEN_W-1:0]);
          REG_ALIGN_MIN_PEAK: glob.align_min_peak <= wdata;
          default: ;
        endcase
      end

      // a refused push in the same cycle as the clear leaves the flag set
      if (wr && reg_addr == REG_QUEUE_STATUS && wdata[16]) overflow_q <= 1'b0;
      if (push_refused) overflow_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr && reg_addr == REG_CMD_WORD1 && !queue_full) begin
      push_cmd <= '{
          tag: word0_q[CMD_TAG_LSB+:TAG_W],
          opcode: hdp_opcode_e'(word0_q[CMD_OPCODE_LSB+:4]),
          channel: word0_q[CMD_CHANNEL_LSB+:CMD_CHANNEL_W],
          arg: word0_q[CMD_ARG_LSB+:CMD_ARG_W],
          param: wdata
      };
    end
  end

  // CHANNEL REGISTERS
  logic [NUM_CHANNELS-1:0][31:0] status_word;
  logic [NUM_CHANNELS-1:0][31:0] snap_status_q;
  logic [NUM_CHANNELS-1:0][FP_W-1:0] snap_ep_q;
  logic [NUM_CHANNELS-1:0][CFR_TAP_W-1:0] pulse_tap_q;
  logic [NUM_CHANNELS-1:0] pulse_stage_q;
  logic [NUM_CHANNELS-1:0][31:0] chan_rdata;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic chan_wr;
    logic pairing_wr;

    assign chan_wr = wr && chan_region && chan_index == CHANNEL_W'(c) && !odd_locked[c];
    assign pairing_wr = wr && pairing_hit && pairing_index == CHANNEL_W'(c) && !solve_pending[c] &&
        !odd_locked[c];
    assign status_word[c] = {
      8'd0,
      capture_aligned[c],
      capture_valid[c],
      lease_held[c],
      commit_armed[c],
      lut_staged[c],
      poly_staged[c],
      status[c].fault,
      status[c].converged,
      status[c].round,
      5'd0,
      status[c].state
    };

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        chan[c] <= '{
            loop_delay: '0,
            settle: SETTLE_RESET,
            cfr_threshold: {CFR_STAGES{CFR_THRESHOLD_RESET}},
            cfr_window: {CFR_STAGES{CFR_WINDOW_RESET}},
            plim_threshold: '1,
            plim_block_log2: '0,
            meter_log2: '0,
            plim_enable: 1'b0,
            pairing: PAIRING_NONE
        };
        pulse_tap_q[c] <= '0;
        pulse_stage_q[c] <= 1'b0;
        snap_status_q[c] <= '0;
        snap_ep_q[c] <= '0;
      end else begin
        if (chan_wr) begin
          unique case (chan_reg)
            CH_LOOP_DELAY: chan[c].loop_delay <= wdata[15:0];
            CH_SETTLE: chan[c].settle <= wdata[15:0];
            CH_CFR_THRESHOLD: chan[c].cfr_threshold <= wdata;
            CH_CFR_WINDOW: begin
              chan[c].cfr_window[0] <= window_field(wdata[CFR_WIN_W-1:0]);
              chan[c].cfr_window[1] <= window_field(wdata[8+:CFR_WIN_W]);
            end
            CH_PULSE_ADDR: begin
              pulse_tap_q[c]   <= tap_field(wdata[CFR_TAP_W-1:0]);
              pulse_stage_q[c] <= wdata[8];
            end
            CH_PULSE_DATA:
            pulse_tap_q[c] <= (pulse_tap_q[c] >= TAP_LAST) ? '0 : pulse_tap_q[c] + 1'b1;
            CH_PLIM_THRESHOLD: chan[c].plim_threshold <= wdata;
            CH_PLIM_CONFIG: begin
              chan[c].plim_block_log2 <= wdata[3:0];
              chan[c].plim_enable <= wdata[8];
              chan[c].meter_log2 <= wdata[15:12];
            end
            default: ;
          endcase
        end
        // bytes of terms the build does not have stay zero
        if (pairing_wr) begin
          for (int term = 0; term < TERMS; term++) begin
            chan[c].pairing[term] <= pairing_written[term];
          end
        end
        if (snapshot[c]) begin
          snap_status_q[c] <= status_word[c];
          snap_ep_q[c] <= status[c].ep;
        end
      end
    end

    always_comb begin
      unique case (chan_reg)
        CH_STATUS: chan_rdata[c] = status_word[c];
        CH_EP: chan_rdata[c] = status[c].ep;
        CH_SNAP_STATUS: chan_rdata[c] = snap_status_q[c];
        CH_SNAP_EP: chan_rdata[c] = snap_ep_q[c];
        CH_LOOP_DELAY: chan_rdata[c] = {16'd0, chan[c].loop_delay};
        CH_SETTLE: chan_rdata[c] = {16'd0, chan[c].settle};
        CH_CFR_THRESHOLD: chan_rdata[c] = chan[c].cfr_threshold;
        CH_CFR_WINDOW: chan_rdata[c] = {20'd0, chan[c].cfr_window[1], 4'd0, chan[c].cfr_window[0]};
        CH_PULSE_ADDR: chan_rdata[c] = {23'd0, pulse_stage_q[c], 2'd0, pulse_tap_q[c]};
        CH_PLIM_THRESHOLD: chan_rdata[c] = chan[c].plim_threshold;
        CH_PLIM_CONFIG:
        chan_rdata[c] = {
          16'd0, chan[c].meter_log2, 3'd0, chan[c].plim_enable, 4'd0, chan[c].plim_block_log2
        };
        CH_METER_IN: chan_rdata[c] = meter_in[c];
        CH_METER_OUT: chan_rdata[c] = meter_out[c];
        CH_SAT_COUNT: chan_rdata[c] = sat_count[c];
        CH_CFR_SKIPPED: chan_rdata[c] = cfr_skipped[c];
        default: chan_rdata[c] = '0;
      endcase
      if (odd_locked[c] && !settings_reg) chan_rdata[c] = '0;
    end
  end

  // WRITES REFUSED ON AN ODD LANE
  logic settings_refused;

  always_comb begin
    settings_refused = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (chan_index == CHANNEL_W'(c) && odd_locked[c]) settings_refused = 1'b1;
    end
    settings_refused = settings_refused && wr && chan_region && settings_reg;
  end

  // PULSE WRITES
  logic pulse_write;
  logic [CHANNEL_W-1:0] pulse_write_channel;

  assign pulse_write = wr && chan_region && chan_reg == CH_PULSE_DATA && chan_built &&
      !settings_refused;
  assign pulse_write_channel = chan_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_valid <= 1'b0;
    end else begin
      pulse_valid <= pulse_write;
    end
  end

  always_ff @(posedge clk) begin
    if (pulse_write) begin
      pulse_channel <= pulse_write_channel;
      pulse_data <= hdp_iq_t'(wdata);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (pulse_write_channel == CHANNEL_W'(c)) begin
          pulse_stage <= pulse_stage_q[c];
          pulse_tap   <= pulse_tap_q[c];
        end
      end
    end
  end

  // READ DATA
  logic [31:0] global_rdata;
  logic [31:0] pairing_rdata;

  always_comb begin
    pairing_rdata = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (pairing_index == CHANNEL_W'(c)) pairing_rdata = pairing_to_word(chan[c].pairing);
    end
  end

  always_comb begin
    unique case (reg_addr)
      REG_ID: global_rdata = HDP_ID_VALUE;
      REG_BUILD: global_rdata = BUILD_VALUE;
      REG_VERSION: global_rdata = HDP_VERSION_VALUE;
      REG_CMD_WORD0: global_rdata = word0_q;
      REG_QUEUE_STATUS: global_rdata = {15'd0, overflow_q, 3'd0, compl_count, 3'd0, queue_count};
      REG_COMPLETION:
      global_rdata = {
        compl_valid,
        7'd0,
        compl.tag,
        5'd0,
        compl.channel,
        compl.opcode,
        compl.status
      } & {32{compl_valid}};
      REG_IRQ_STATUS: global_rdata = 32'(irq_status);
      REG_IRQ_ENABLE: global_rdata = 32'(irq_enable);
      REG_CONV_THRESHOLD: global_rdata = glob.conv_threshold;
      REG_SINGULAR_THRESHOLD: global_rdata = glob.singular_threshold;
      REG_VERIFY_MARGIN: global_rdata = glob.verify_margin;
      REG_VERIFY_FLOOR: global_rdata = glob.verify_floor;
      REG_EP_PEAK: global_rdata = 32'(glob.ep_peak);
      REG_WAIT_TIMEOUT: global_rdata = glob.wait_timeout;
      REG_LEASE_TIMEOUT: global_rdata = glob.lease_timeout;
      REG_ALIGN_CORR_LEN: global_rdata = 32'(glob.align_corr_len);
      REG_ALIGN_MIN_PEAK: global_rdata = glob.align_min_peak;
      REG_WIDE_MODE: global_rdata = wide_rdata;
      default: global_rdata = '0;
    endcase
  end

  always_comb begin
    rdata = '0;
    if (pairing_hit) rdata = pairing_rdata;
    else if (global_hit) rdata = global_rdata;
    else if (chan_region) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (chan_index == CHANNEL_W'(c)) rdata = chan_rdata[c];
      end
    end
  end

  // Window writes, refused pushes and refused PAIRING writes end with an error. Window reads are
  // answered elsewhere.
  assign err = (wr && addr[PADDR_W-1]) || push_refused || pairing_refused;
  assign wide_err = wide_refused || settings_refused;

endmodule
