// Shared observation capture into the reference and observation memories.
module hdp_cap
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    /* verilator lint_off UNUSEDPARAM */  // the capture margin is sized for the deepest build
    parameter int unsigned MEMORY_DEPTH = 3,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned CROSS_TERMS = 2
) (
    input logic clk,
    input logic rst_n,

    hdp_cfg_if.unit   cfg,
    hdp_job_if.engine job,
    hdp_tap_if.dst    tap,

    input logic [NUM_CHANNELS-1:0] plim_trip,
    input logic                    buffer_in_use, // an alignment or solver job runs

    input  logic [  2*OBS_W-1:0] s_axis_obs_tdata,
    input  logic [CHANNEL_W-1:0] s_axis_obs_tdest,
    input  logic                 s_axis_obs_tvalid,
    output logic                 s_axis_obs_tready,

    output logic [CHANNEL_W-1:0] orx_sel,
    output logic                 orx_en,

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

  logic [NUM_CHANNELS-1:0][15:0] loop_delay;
  logic [NUM_CHANNELS-1:0][15:0] settle;
  logic [NUM_CHANNELS-1:0] tap_tdd;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the bound checker
  logic [NUM_CHANNELS-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ref_write;
  logic obs_write;
  logic [CAP_ADDR_W-1:0] ref_write_addr;
  logic [CAP_ADDR_W-1:0] obs_write_addr;
  logic capturing;

  // memory ports, registered in front of the macros
  logic ref_en_q;
  logic ref_we_q;
  logic [CAP_ADDR_W-1:0] ref_addr_q;
  logic [CAP_WORD_W-1:0] ref_wdata_q;
  logic obs_en_q;
  logic obs_we_q;
  logic [CAP_ADDR_W-1:0] obs_addr_q;
  logic [CAP_WORD_W-1:0] obs_wdata_q;
  logic [CAP_WORD_W-1:0] ref_rdata;
  logic [CAP_WORD_W-1:0] obs_rdata;

  logic capmem_port_q;
  logic ready_q;
  win_state_e win_state_q;
  logic win_blocked;
  logic win_issue;
  logic win_obs_q;

  hdp_iq_t ref_sample;
  logic [CAP_WORD_W-1:0] obs_word;
  logic signed [OBS_W-1:0] obs_i;
  logic signed [OBS_W-1:0] obs_q;

  // CONFIGURATION SLICES
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_cfg
    assign loop_delay[ch] = cfg.chan[ch].loop_delay;
    assign settle[ch] = cfg.chan[ch].settle;
    assign tap_tdd[ch] = tap.side[ch].tdd;
  end

  // CONTROL
  hdp_cap_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CROSS_TERMS (CROSS_TERMS)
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
      .tap_tdd(tap_tdd),
      .plim_trip(plim_trip),
      .obs_tdest(s_axis_obs_tdest),
      .obs_tvalid(s_axis_obs_tvalid),
      .orx_sel(orx_sel),
      .orx_en(orx_en),
      .grant(grant),
      .ref_write(ref_write),
      .ref_addr(ref_write_addr),
      .obs_write(obs_write),
      .obs_addr(obs_write_addr),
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
  assign obs_i = s_axis_obs_tdata[OBS_W-1:0];
  assign obs_q = s_axis_obs_tdata[2*OBS_W-1:OBS_W];
  assign obs_word = {{EXT_W{obs_q[OBS_W-1]}}, obs_q, {EXT_W{obs_i[OBS_W-1]}}, obs_i};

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

  // MEMORY PORTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_en_q <= 1'b0;
      ref_we_q <= 1'b0;
      obs_en_q <= 1'b0;
      obs_we_q <= 1'b0;
      capmem_port_q <= 1'b0;
    end else begin
      ref_en_q <= ref_write || capmem.req || win_issue;
      ref_we_q <= ref_write;
      obs_en_q <= obs_write || capmem.req || win_issue;
      obs_we_q <= obs_write;
      capmem_port_q <= capmem.req && !ref_write && !obs_write;
    end
  end

  always_ff @(posedge clk) begin
    ref_wdata_q <= ref_sample;
    obs_wdata_q <= obs_word;
    if (ref_write) ref_addr_q <= ref_write_addr;
    else if (capmem.req) ref_addr_q <= capmem.ref_addr;
    else ref_addr_q <= win.addr[CAP_ADDR_W-1:0];
    if (obs_write) obs_addr_q <= obs_write_addr;
    else if (capmem.req) obs_addr_q <= capmem.obs_addr;
    else obs_addr_q <= win.addr[CAP_ADDR_W-1:0];
  end

  hdp_ram_sp #(
      .WIDTH(CAP_WORD_W),
      .DEPTH(CAP_DEPTH)
  ) u_ref_ram (
      .clk(clk),
      .en(ref_en_q),
      .we(ref_we_q),
      .addr(ref_addr_q),
      .wdata(ref_wdata_q),
      .rdata(ref_rdata)
  );

  hdp_ram_sp #(
      .WIDTH(CAP_WORD_W),
      .DEPTH(CAP_DEPTH)
  ) u_obs_ram (
      .clk(clk),
      .en(obs_en_q),
      .we(obs_we_q),
      .addr(obs_addr_q),
      .wdata(obs_wdata_q),
      .rdata(obs_rdata)
  );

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
