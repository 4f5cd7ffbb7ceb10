// Job, pass, working-store hazard and LMS loop checks of hdp_solve.
module hdp_solve_chk
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_req,
    input logic                 job_ready,
    input logic                 job_done,
    input logic                 job_busy,
    input logic                 pass_req,
    input logic                 pass_ready,
    input logic                 pass_basis_on_x,
    input logic                 issue,
    input logic                 read_a,
    input logic                 read_b,
    input logic                 read_c,
    input logic [WS_ADDR_W-1:0] addr_a,
    input logic [WS_ADDR_W-1:0] addr_b,
    input logic [WS_ADDR_W-1:0] addr_c,
    input logic                 write_d,
    input logic [WS_ADDR_W-1:0] addr_d,
    input logic                 ws_we,
    input logic                 pass_lms,
    input logic                 lms_update,
    input logic                 lms_pop,
    input logic                 lms_fifo_empty,
    input logic                 lms_fifo_full,
    input logic                 sample_valid,
    input logic                 flag_singular,
    input logic                 table_write,
    input logic                 store_write,
    input logic                 pairing_write,
    input logic                 cross_table,
    input hdp_pairing_t         conversion_pairing,
    input hdp_pairing_t         pass_pairing
);

  localparam int unsigned WRITE_DELAY = WRITE_AFTER_ISSUE;

  // Writes issued and not yet in the working store
  logic [WRITE_DELAY-1:0] pending_valid;
  logic [WRITE_DELAY-1:0][WS_ADDR_W-1:0] pending_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {pending_valid[WRITE_DELAY-2:0], issue && write_d};
      pending_addr  <= {pending_addr[WRITE_DELAY-2:0], addr_d};
    end
  end

  function automatic logic hits_pending(input logic [WS_ADDR_W-1:0] addr,
                                        input logic [WRITE_DELAY-1:0] valid,
                                        input logic [WRITE_DELAY-1:0][WS_ADDR_W-1:0] addrs);
    hits_pending = 1'b0;
    for (int stage = 0; stage < WRITE_DELAY; stage++) begin
      if (valid[stage] && (addrs[stage] == addr)) hits_pending = 1'b1;
    end
  endfunction

  // SCHEDULE HAZARDS
  read_a_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue && read_a |-> !hits_pending(
      addr_a, pending_valid, pending_addr
  ));

  read_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue && read_b |-> !hits_pending(
      addr_b, pending_valid, pending_addr
  ));

  read_c_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue && read_c |-> !hits_pending(
      addr_c, pending_valid, pending_addr
  ));

  // LMS UPDATE LOOP
  // Updates of D issued and not yet in the working store
  logic [WRITE_DELAY-1:0] update_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) update_valid <= '0;
    else update_valid <= {update_valid[WRITE_DELAY-2:0], issue && lms_update};
  end

  update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue && lms_update |-> !hits_pending(
      addr_d, update_valid, pending_addr
  ));

  fifo_never_dry :
  assert property (@(posedge clk) disable iff (!rst_n) lms_pop |-> !lms_fifo_empty);

  fifo_never_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) sample_valid |-> !lms_fifo_full);

  lms_pass_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pass_req && !pass_ready |=> $stable(
      pass_lms
  ));

  // SINGULAR JOBS
  no_table_write_when_singular :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> !flag_singular);

  no_pairing_write_when_singular :
  assert property (@(posedge clk) disable iff (!rst_n) pairing_write |-> !flag_singular);

  // CROSS TERMS
  pairing_after_cross_tables :
  assert property (@(posedge clk) disable iff (!rst_n) pairing_write |-> !table_write && cross_table);

  pairing_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) pairing_write |=> !pairing_write);

  // The pairing write of a conversion comes three cycles after its last cross-table read, with no
  // spare cycle before a pass can change the pairing, so the tables and the pairing must agree.
  pairing_held_to_its_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##3 pairing_write |-> conversion_pairing == $past(conversion_pairing, 1) &&
      conversion_pairing == $past(conversion_pairing, 2) && conversion_pairing == $past(conversion_pairing, 3));

  // A SOLVE uses the pairing it was dispatched with for the whole job. The attempt starts a cycle
  // ahead, so that reset, which disables every attempt in flight, holds the check off until $past
  // no longer reaches before it.
  pass_pairing_held_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 $past(job_busy) && job_busy |-> $stable(pass_pairing));

  no_store_write_when_singular :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> !flag_singular);

  // JOB HANDSHAKE
  ready_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> !job_busy);

  done_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !job_busy);

  accepted_job_runs :
  assert property (@(posedge clk) disable iff (!rst_n) job_req && job_ready |=> job_busy);

  // PASS REQUEST
  pass_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) pass_req && !pass_ready |=> pass_req);

  pass_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pass_req && !pass_ready |=> $stable(
      pass_basis_on_x
  ));

  passes_only_in_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) pass_req |-> job_busy);

  store_writes_only_in_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) ws_we |-> job_busy);

endmodule

bind hdp_solve hdp_solve_chk u_solve_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_req(job.req),
    .job_ready(job.ready),
    .job_done(job.done),
    .job_busy(job.busy),
    .pass_req(pass.req),
    .pass_ready(pass.ready),
    .pass_basis_on_x(pass.basis_on_x),
    .issue(issue || lms_issue),
    .read_a(lms_issue ? !lms_a_sample && !lms_table_read : !ui.a.from_const),
    .read_b(lms_issue ? !lms_b_sample : !ui.b.from_const),
    .read_c(lms_issue ? !lms_c_sample :
                !ui.c.from_const && !(ui.c_first_zero && (loop_k == k_first))),
    .addr_a(lms_issue ? lms_addr_a : addr_a),
    .addr_b(lms_issue ? lms_addr_b : addr_b),
    .addr_c(lms_issue ? lms_addr_c : addr_c),
    .write_d(lms_issue || ui.write),
    .addr_d(lms_issue ? lms_addr_d : addr_d),
    .ws_we(ws_write),
    .pass_lms(pass.lms),
    .lms_update(lms_update),
    .lms_pop(lms_pop),
    .lms_fifo_empty(lms_fifo_empty),
    .lms_fifo_full(lms_fifo_full),
    .sample_valid(pass.sample_valid),
    .flag_singular(flag_singular),
    // The solver's own drive of the table writes, not the shared interface, which a testbench may
    // force to stage banks without a solve.
    .table_write(u_table.table_out_valid),
    .store_write(store_wr_en),
    .pairing_write(u_table.pairing_wr_q),
    .cross_table(u_table.xterm),
    .conversion_pairing(conv_pairing),
    .pass_pairing(pass.pairing)
);
