// APB4 register block: configuration, command queue port, status, interrupt and memory windows.
module hdp_regs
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

    input  logic [PADDR_W-1:0] paddr,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,
    output logic               irq,

    hdp_cfg_if.regs     cfg,
    hdp_cmd_if.regs     cmd,
    hdp_pulse_wr_if.src pulse_wr,
    hdp_win_if.master   cap_win,
    hdp_win_if.master   coef_win
);

  // Every write is a full word and protection is not checked. The transfer is decoded in its
  // address phase, so penable only matters to the bound protocol checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_apb;
  assign unused_apb = ^{penable, pstrb, pprot};
  /* verilator lint_on UNUSEDSIGNAL */

  // APB FRONT END
  logic access;
  logic resp_valid;
  logic [31:0] resp_rdata;
  logic resp_err;

  hdp_regs_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .access(access),
      .resp_valid(resp_valid),
      .resp_rdata(resp_rdata),
      .resp_err(resp_err)
  );

  // REGISTER FILE
  logic [31:0] file_rdata;
  logic file_err;
  logic overflow_event;
  logic irq_status_write;
  logic irq_enable_write;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [NUM_CHANNELS-1:0] fault;
  hdp_chan_cfg_t [NUM_CHANNELS-1:0] chan;
  logic wide_err;

  hdp_regs_file #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .POLY_ORDER(POLY_ORDER),
      .MEMORY_DEPTH(MEMORY_DEPTH),
      .LUT_NODES(LUT_NODES),
      .CROSS_TERMS(CROSS_TERMS),
      .WIDE_MODE(WIDE_MODE)
  ) u_file (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .write(pwrite),
      .addr(paddr),
      .wdata(pwdata),
      .rdata(file_rdata),
      .err(file_err),
      .glob(cfg.glob),
      .chan(chan),
      .meter_in(cfg.meter_in),
      .meter_out(cfg.meter_out),
      .sat_count(cfg.sat_count),
      .cfr_skipped(cfg.cfr_skipped),
      .push(cmd.push),
      .push_cmd(cmd.cmd),
      .queue_full(cmd.full),
      .queue_count(cmd.queue_count),
      .compl_pop(cmd.compl_pop),
      .compl_valid(cmd.compl_valid),
      .compl(cmd.compl),
      .compl_count(cmd.compl_count),
      .snapshot(cmd.snapshot),
      .status(cmd.status),
      .poly_staged(cmd.poly_staged),
      .lut_staged(cmd.lut_staged),
      .commit_armed(cmd.commit_armed),
      .lease_held(cmd.lease_held),
      .capture_valid(cmd.capture_valid),
      .capture_aligned(cmd.capture_aligned),
      .solve_pending(cmd.solve_pending),
      .pulse_valid(pulse_wr.valid),
      .pulse_channel(pulse_wr.channel),
      .pulse_stage(pulse_wr.stage),
      .pulse_tap(pulse_wr.tap),
      .pulse_data(pulse_wr.data),
      .overflow_event(overflow_event),
      .irq_status_write(irq_status_write),
      .irq_enable_write(irq_enable_write),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .chan_idle(cmd.chan_idle),
      .wide_err(wide_err),
      .mode_change(cmd.mode_change),
      .wide(cfg.wide),
      .flush(cfg.flush)
  );

  // SETTINGS OF A WIDE PAIR
  // The odd lane runs on the settings of its even lane, so its units can keep reading their own
  // channel's entry.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_settings
    if (c % LANES == 1) begin : g_odd
      assign cfg.chan[c] = cfg.wide[c] ? chan[c-1] : chan[c];
    end else begin : g_even
      assign cfg.chan[c] = chan[c];
    end
  end

  // MEMORY WINDOWS
  logic window_hit;
  logic window_valid;
  logic [31:0] window_rdata;
  logic window_err;

  hdp_regs_win #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_win (
      .clk(clk),
      .rst_n(rst_n),
      .access(access),
      .write(pwrite),
      .addr(paddr),
      .hit(window_hit),
      .resp_valid(window_valid),
      .resp_rdata(window_rdata),
      .resp_err(window_err),
      .cap_win(cap_win),
      .coef_win(coef_win)
  );

  // RESPONSE
  always_comb begin
    resp_valid = access && !window_hit;
    resp_rdata = file_rdata;
    resp_err   = file_err || wide_err;
    if (window_valid) begin
      resp_valid = 1'b1;
      resp_rdata = window_rdata;
      resp_err   = window_err;
    end
  end

  // INTERRUPT
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_fault
    assign fault[c] = cmd.status[c].fault;
  end

  hdp_regs_irq #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .compl_written(cmd.compl_pushed),
      .overflow(overflow_event),
      .fault(fault),
      .compl_count(cmd.compl_count),
      .status_write(irq_status_write),
      .enable_write(irq_enable_write),
      .wdata(pwdata[IRQ_W-1:0]),
      .status(irq_status),
      .enable(irq_enable),
      .irq(irq)
  );

endmodule
