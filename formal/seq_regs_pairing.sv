// Register file with free accesses and sequencer status, for the proof of the PAIRING lock.
module seq_regs_pairing_wrap
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNELS = 2,
    parameter int unsigned CROSS_TERMS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic               access,
    input logic               write,
    input logic [PADDR_W-1:0] addr,
    input logic [       31:0] wdata,

    input logic                                  queue_full,
    input logic                                  compl_valid,
    input hdp_compl_t                            compl,
    input logic             [         4:0]       queue_count,
    input logic             [         4:0]       compl_count,
    input logic             [CHANNELS-1:0]       snapshot,
    input hdp_chan_status_t [CHANNELS-1:0]       status,
    input logic             [CHANNELS-1:0]       solve_pending,
    input logic             [CHANNELS-1:0]       other_status,
    input logic             [CHANNELS-1:0][31:0] counters,
    input logic             [   IRQ_W-1:0]       irq_status,
    input logic             [   IRQ_W-1:0]       irq_enable
);

  localparam int TERMS = int'(CROSS_TERMS);

  logic [31:0] rdata;
  logic err;
  hdp_glob_cfg_t glob;
  hdp_chan_cfg_t [CHANNELS-1:0] chan;

  hdp_regs_file #(
      .NUM_CHANNELS(CHANNELS),
      .CROSS_TERMS (CROSS_TERMS)
  ) u_file (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .write(write),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata),
      .err(err),
      .glob(glob),
      .chan(chan),
      .meter_in(counters),
      .meter_out(counters),
      .sat_count(counters),
      .cfr_skipped(counters),
      .push(),
      .push_cmd(),
      .queue_full(queue_full),
      .queue_count(queue_count),
      .compl_pop(),
      .compl_valid(compl_valid),
      .compl(compl),
      .compl_count(compl_count),
      .snapshot(snapshot),
      .status(status),
      .poly_staged(other_status),
      .lut_staged(other_status),
      .commit_armed(other_status),
      .lease_held(other_status),
      .capture_valid(other_status),
      .capture_aligned(other_status),
      .solve_pending(solve_pending),
      .pulse_valid(),
      .pulse_channel(),
      .pulse_stage(),
      .pulse_tap(),
      .pulse_data(),
      .overflow_event(),
      .irq_status_write(),
      .irq_enable_write(),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .chan_idle(other_status),
      .wide_err(),
      .mode_change(),
      .wide(),
      .flush()
  );

  logic in_reset = 1'b1;

  always_ff @(posedge clk) in_reset <= 1'b0;

  always_comb begin
    if (in_reset) assume (!rst_n);
  end

  // ACCESS TO A PAIRING REGISTER
  logic pairing_access;
  logic [2:0] pairing_channel;
  hdp_pairing_t word;
  hdp_pairing_t written;

  assign pairing_access = access && addr[PADDR_W-1:5] == REG_PAIRING_BASE[PADDR_W-1:5];
  assign pairing_channel = addr[4:2];
  assign word = word_to_pairing(wdata);

  always_comb begin
    written = PAIRING_NONE;
    for (int term = 0; term < TERMS; term++) written[term] = word[term];
  end

  // PREVIOUS CYCLE
  logic past_valid_q;
  hdp_pairing_t [CHANNELS-1:0] pairing_q;
  logic [CHANNELS-1:0] accepted_q;
  hdp_pairing_t written_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    written_q <= written;
    for (int c = 0; c < CHANNELS; c++) begin
      pairing_q[c] <= chan[c].pairing;
      accepted_q[c] <= rst_n && pairing_access && write && pairing_channel == 3'(c) &&
          CROSS_TERMS > 0 && !solve_pending[c];
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      if (pairing_access && write) begin
        // refused exactly while a SOLVE of a built channel is pending
        assert (err == (CROSS_TERMS > 0 && 32'(pairing_channel) < CHANNELS &&
                        solve_pending[pairing_channel]));
      end
      if (pairing_access && !write) begin
        assert (!err);
        if (CROSS_TERMS > 0 && 32'(pairing_channel) < CHANNELS) begin
          assert (rdata == pairing_to_word(chan[pairing_channel].pairing));
        end else begin
          assert (rdata == '0);
        end
      end
      for (int c = 0; c < CHANNELS; c++) begin
        // bytes of terms the build lacks hold zero
        for (int term = TERMS; term < CROSS_TERMS_MAX; term++) assert (chan[c].pairing[term] == '0);
        if (past_valid_q) begin
          assert (chan[c].pairing == (accepted_q[c] ? written_q : pairing_q[c]));
        end
      end
    end
  end

endmodule
