// Shared observation capture into the reference and observation memories.
module hdp_cap
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    /* verilator lint_off UNUSEDPARAM */  // the capture margin is sized for the deepest build
    parameter int unsigned MEMORY_DEPTH = 3,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned WIDE_MODE = 0
) (
    input logic clk,
    input logic rst_n,

    hdp_cfg_if.unit   cfg,
    hdp_job_if.engine job,
    hdp_tap_if.dst    tap,

    input logic [NUM_CHANNELS-1:0] plim_trip,
    input logic                    buffer_in_use, // an alignment or solver job runs

    input  logic [(1+WIDE_MODE)*2*OBS_W-1:0] s_axis_obs_tdata,
    input  logic [            CHANNEL_W-1:0] s_axis_obs_tdest,
    input  logic                             s_axis_obs_tvalid,
    output logic                             s_axis_obs_tready,

    output logic [CHANNEL_W-1:0] orx_sel,
    output logic                 orx_en,
    output logic                 orx_wide,

    hdp_capmem_if.slave capmem,
    hdp_win_if.slave    win
);

  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_PORT,
    WIN_DATA,
    WIN_ACK
  } win_state_e;

  localparam int unsigned EXT_W = SAMPLE_W - OBS_W;
  localparam int unsigned BANKS = 2;  // even and odd sample indices
  localparam int unsigned BANK_DEPTH = CAP_DEPTH / BANKS;
  localparam int unsigned BANK_ADDR_W = CAP_ADDR_W - 1;

  logic [NUM_CHANNELS-1:0][15:0] loop_delay;
  logic [NUM_CHANNELS-1:0][15:0] settle;
  logic [NUM_CHANNELS-1:0] tap_tdd;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic [NUM_CHANNELS-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ref_write;
  logic obs_write;
  logic obs_write_odd;
  logic [CAP_ADDR_W-1:0] ref_write_addr;
  logic [CAP_ADDR_W-1:0] obs_write_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 of the second write is always the odd bank
  logic [CAP_ADDR_W-1:0] obs_odd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic capture_wide;
  /* verilator lint_off UNUSEDSIGNAL */  // read only in a build with wide mode
  logic obs_swap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic capturing;

  // memory ports, registered in front of the macros
  logic [BANKS-1:0] ref_en_q;
  logic ref_we_q;
  logic [CAP_ADDR_W-1:0] ref_addr_q;  // sample index, bit 0 selects the bank
  logic [CAP_WORD_W-1:0] ref_wdata_q;  // even bank, and every narrow write
  logic ref_read_bank_q;
  logic [BANKS-1:0] obs_en_q;
  logic obs_we_q;
  logic [CAP_ADDR_W-1:0] obs_addr_q;
  logic [CAP_WORD_W-1:0] obs_wdata_q;
  logic obs_read_bank_q;

  logic [BANK_ADDR_W-1:0] ref_bank_addr[BANKS];
  logic [CAP_WORD_W-1:0] ref_bank_wdata[BANKS];
  logic [CAP_WORD_W-1:0] ref_bank_rdata[BANKS];
  logic [BANK_ADDR_W-1:0] obs_bank_addr[BANKS];
  logic [CAP_WORD_W-1:0] obs_bank_wdata[BANKS];
  logic [CAP_WORD_W-1:0] obs_bank_rdata[BANKS];
  logic [CAP_WORD_W-1:0] ref_rdata;
  logic [CAP_WORD_W-1:0] obs_rdata;

  logic read_issue;
  logic obs_writing;
  logic [CAP_ADDR_W-1:0] ref_read_index;
  logic [CAP_ADDR_W-1:0] obs_read_index;
  logic [CAP_ADDR_W-1:0] ref_index;
  logic [CAP_ADDR_W-1:0] obs_index;
  logic [BANKS-1:0] ref_bank_en;
  logic [BANKS-1:0] obs_bank_en;

  logic capmem_port_q;
  logic ready_q;
  win_state_e win_state_q;
  logic win_blocked;
  logic win_issue;
  logic win_obs_q;

  hdp_iq_t ref_sample;
  logic [CAP_WORD_W-1:0] obs_word;
  logic [CAP_WORD_W-1:0] obs_even_word;

  // I and Q sign-extended from 14 to 16 bits
  function automatic logic [CAP_WORD_W-1:0] obs_extend(input logic [2*OBS_W-1:0] sample);
    logic [OBS_W-1:0] obs_i;
    logic [OBS_W-1:0] obs_q;
    obs_i = sample[OBS_W-1:0];
    obs_q = sample[2*OBS_W-1:OBS_W];
    return {{EXT_W{obs_q[OBS_W-1]}}, obs_q, {EXT_W{obs_i[OBS_W-1]}}, obs_i};
  endfunction

  // CONFIGURATION SLICES
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_cfg
    assign loop_delay[ch] = cfg.chan[ch].loop_delay;
    assign settle[ch] = cfg.chan[ch].settle;
    assign tap_tdd[ch] = tap.side[ch].tdd;
  end

  // CONTROL
  hdp_cap_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CROSS_TERMS (CROSS_TERMS),
      .WIDE_MODE   (WIDE_MODE)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .job_req(job.req),
      .job_channel(job.job.channel),
      .job_len(job.job.len),
      .job_trig(job.job.trig),
      .job_abort(job.abort),
      .job_ready(job.ready),
      .job_done(job.done),
      .job_status(job.status),
      .job_busy(capturing),
      .loop_delay(loop_delay),
      .settle(settle),
      .wait_timeout(cfg.glob.wait_timeout),
      .chan_wide(cfg.wide),
      .flush(cfg.flush),
      .tap_tdd(tap_tdd),
      .plim_trip(plim_trip),
      .obs_tdest(s_axis_obs_tdest),
      .obs_tvalid(s_axis_obs_tvalid),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .orx_wide(orx_wide),
      .grant(grant),
      .ref_write(ref_write),
      .ref_addr(ref_write_addr),
      .obs_write(obs_write),
      .obs_addr(obs_write_addr),
      .obs_write_odd(obs_write_odd),
      .obs_odd_addr(obs_odd_addr),
      .wide(capture_wide),
      .obs_swap(obs_swap),
      .buf_valid(capmem.buf_valid),
      .buf_channel(capmem.buf_channel),
      .buf_len(capmem.buf_len),
      .buf_seq(capmem.buf_seq)
  );

  assign job.busy = capturing;
  assign job.ep = FLOAT_ZERO;
  assign job.ep_rose = 1'b0;
  assign job.ep_close = 1'b0;

  // INPUT SAMPLES
  always_comb begin
    ref_sample = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (capmem.buf_channel == CHANNEL_W'(ch)) ref_sample = tap.data[ch];
    end
  end
  assign obs_word = obs_extend(s_axis_obs_tdata[2*OBS_W-1:0]);

  // The flop alone would stay high in the first cycle of a reset, so rst_n gates it as well.
  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign s_axis_obs_tready = ready_q && rst_n;

  // WINDOW ARBITRATION
  // A window read takes the port for one cycle only, so it is refused only when a job owns the
  // memories or the alignment read asks for the port in the same cycle.
  assign win_blocked = capturing || buffer_in_use || capmem.req;
  assign win_issue = (win_state_q == WIN_IDLE) && win.req && !win_blocked;

  // BANK SELECT
  // Sample index i sits at word i / 2 of bank i mod 2, so a wide beat writes both banks at once and
  // a read of one sample still takes one bank.
  assign read_issue = capmem.req || win_issue;
  assign obs_writing = obs_write || obs_write_odd;
  assign ref_read_index = capmem.req ? capmem.ref_addr : win.addr[CAP_ADDR_W-1:0];
  assign obs_read_index = capmem.req ? capmem.obs_addr : win.addr[CAP_ADDR_W-1:0];
  assign ref_index = ref_write ? ref_write_addr : ref_read_index;
  assign obs_index = obs_writing ? obs_write_addr : obs_read_index;

  always_comb begin
    if (ref_write) begin
      ref_bank_en[0] = capture_wide || !ref_index[0];
      ref_bank_en[1] = capture_wide || ref_index[0];
    end else begin
      ref_bank_en[0] = read_issue && !ref_index[0];
      ref_bank_en[1] = read_issue && ref_index[0];
    end
    if (obs_writing) begin
      obs_bank_en[0] = obs_write && !obs_index[0];
      obs_bank_en[1] = (obs_write && obs_index[0]) || obs_write_odd;
    end else begin
      obs_bank_en[0] = read_issue && !obs_index[0];
      obs_bank_en[1] = read_issue && obs_index[0];
    end
  end

  // MEMORY PORTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_en_q <= '0;
      ref_we_q <= 1'b0;
      obs_en_q <= '0;
      obs_we_q <= 1'b0;
      capmem_port_q <= 1'b0;
    end else begin
      ref_en_q <= ref_bank_en;
      ref_we_q <= ref_write;
      obs_en_q <= obs_bank_en;
      obs_we_q <= obs_writing;
      capmem_port_q <= capmem.req && !ref_write && !obs_writing;
    end
  end

  always_ff @(posedge clk) begin
    ref_wdata_q <= ref_sample;
    obs_wdata_q <= obs_even_word;
    ref_addr_q  <= ref_index;
    obs_addr_q  <= obs_index;
  end

  // The bank of the last read selects the output, so the output holds between reads.
  always_ff @(posedge clk) begin
    if (|ref_en_q && !ref_we_q) ref_read_bank_q <= ref_addr_q[0];
    if (|obs_en_q && !obs_we_q) obs_read_bank_q <= obs_addr_q[0];
  end

  assign ref_bank_addr[0]  = ref_addr_q[CAP_ADDR_W-1:1];
  assign ref_bank_addr[1]  = ref_addr_q[CAP_ADDR_W-1:1];
  assign ref_bank_wdata[0] = ref_wdata_q;
  assign obs_bank_addr[0]  = obs_addr_q[CAP_ADDR_W-1:1];
  assign obs_bank_wdata[0] = obs_wdata_q;

  // WIDE BEATS
  if (WIDE_MODE != 0) begin : g_wide
    hdp_iq_t ref_partner;
    logic [CAP_WORD_W-1:0] obs_high_word;
    logic [CAP_WORD_W-1:0] ref_odd_wdata_q;
    logic [CAP_WORD_W-1:0] obs_odd_wdata_q;
    logic [BANK_ADDR_W-1:0] obs_odd_addr_q;

    always_comb begin
      ref_partner = '0;
      for (int ch = 1; ch < NUM_CHANNELS; ch += 2) begin
        if ((capmem.buf_channel | CHANNEL_W'(1)) == CHANNEL_W'(ch)) ref_partner = tap.data[ch];
      end
    end
    assign obs_high_word = obs_extend(s_axis_obs_tdata[4*OBS_W-1:2*OBS_W]);

    // A window that starts at an odd sample takes its even samples from the high half.
    assign obs_even_word = obs_swap ? obs_high_word : obs_word;

    always_ff @(posedge clk) begin
      ref_odd_wdata_q <= capture_wide ? ref_partner : ref_sample;
      obs_odd_wdata_q <= (capture_wide && !obs_swap) ? obs_high_word : obs_word;
      obs_odd_addr_q  <= obs_write_odd ? obs_odd_addr[CAP_ADDR_W-1:1] : obs_index[CAP_ADDR_W-1:1];
    end

    assign ref_bank_wdata[1] = ref_odd_wdata_q;
    assign obs_bank_wdata[1] = obs_odd_wdata_q;
    assign obs_bank_addr[1]  = obs_odd_addr_q;
  end else begin : g_narrow
    assign obs_even_word = obs_word;
    assign ref_bank_wdata[1] = ref_wdata_q;
    assign obs_bank_wdata[1] = obs_wdata_q;
    assign obs_bank_addr[1] = obs_addr_q[CAP_ADDR_W-1:1];
  end

  // CAPTURE MEMORIES
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    hdp_ram_sp #(
        .WIDTH(CAP_WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ref_ram (
        .clk(clk),
        .en(ref_en_q[bank]),
        .we(ref_we_q),
        .addr(ref_bank_addr[bank]),
        .wdata(ref_bank_wdata[bank]),
        .rdata(ref_bank_rdata[bank])
    );

    hdp_ram_sp #(
        .WIDTH(CAP_WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_obs_ram (
        .clk(clk),
        .en(obs_en_q[bank]),
        .we(obs_we_q),
        .addr(obs_bank_addr[bank]),
        .wdata(obs_bank_wdata[bank]),
        .rdata(obs_bank_rdata[bank])
    );
  end

  assign ref_rdata = ref_read_bank_q ? ref_bank_rdata[1] : ref_bank_rdata[0];
  assign obs_rdata = obs_read_bank_q ? obs_bank_rdata[1] : obs_bank_rdata[0];

  // ALIGNMENT READ PORT
  always_ff @(posedge clk) begin
    if (!rst_n) capmem.rvalid <= 1'b0;
    else capmem.rvalid <= capmem_port_q;
  end

  assign capmem.ref_data = ref_rdata;
  assign capmem.obs_data = obs_rdata;

  // REGISTER WINDOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_state_q <= WIN_IDLE;
      win.ack <= 1'b0;
      win.err <= 1'b0;
      win.rdata <= '0;
      win_obs_q <= 1'b0;
    end else begin
      win.ack <= 1'b0;
      case (win_state_q)
        WIN_IDLE: begin
          if (win.req && win_blocked) begin
            win.ack <= 1'b1;
            win.err <= 1'b1;
            win.rdata <= '0;
            win_state_q <= WIN_ACK;
          end else if (win_issue) begin
            win_obs_q   <= win.addr[CAP_ADDR_W];
            win_state_q <= WIN_PORT;
          end
        end
        WIN_PORT: win_state_q <= WIN_DATA;
        WIN_DATA: begin
          win.ack <= 1'b1;
          win.err <= 1'b0;
          win.rdata <= win_obs_q ? obs_rdata : ref_rdata;
          win_state_q <= WIN_ACK;
        end
        WIN_ACK:  win_state_q <= WIN_IDLE;
        default:  win_state_q <= WIN_IDLE;
      endcase
    end
  end

endmodule
