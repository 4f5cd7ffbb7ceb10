// Two-channel sequencer with free engines and sample path, for the model checker.
module seq_wrap
  import hdp_pkg::*;
#(
    localparam int unsigned CHANNELS = 2,
    localparam int unsigned ENGINES  = 3
) (
    input logic clk,
    input logic rst_n,

    // commands, tagged here with their slot and push number
    input logic                            push,
    input hdp_opcode_e                     push_opcode,
    input logic        [CMD_CHANNEL_W-1:0] push_channel,
    input logic        [    CMD_ARG_W-1:0] push_arg,
    input logic        [             31:0] push_param,
    input logic                            compl_pop,

    input logic [CHANNELS-1:0] plim_trip,
    input logic [        31:0] wait_timeout,
    input logic [        31:0] lease_timeout,

    // engines, index 0 capture, 1 alignment, 2 solver
    input logic        [ENGINES-1:0] job_ready,
    input logic        [ENGINES-1:0] job_done,
    input hdp_status_e [ENGINES-1:0] job_status,
    input logic        [   FP_W-1:0] solve_ep,
    input logic                      solve_ep_rose,
    input logic                      solve_ep_close,

    // sample path
    input logic [CHANNELS-1:0]                     tag_issued,
    input logic [CHANNELS-1:0][SAMPLE_INDEX_W-1:0] sample_index,
    input logic [CHANNELS-1:0]                     lut_swapped,
    input logic [CHANNELS-1:0]                     poly_swapped
);

  hdp_cfg_if #(.NUM_CHANNELS(CHANNELS)) cfg ();
  hdp_cmd_if #(.NUM_CHANNELS(CHANNELS)) cmd ();
  hdp_bank_if #(.NUM_CHANNELS(CHANNELS)) bank ();
  hdp_job_if cap_job ();
  hdp_job_if align_job ();
  hdp_job_if solve_job ();

  hdp_seq #(
      .NUM_CHANNELS(CHANNELS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .cmd(cmd.seq),
      .bank(bank.seq),
      .plim_trip(plim_trip),
      .cap_job(cap_job.seq),
      .align_job(align_job.seq),
      .solve_job(solve_job.seq)
  );

  // ENVIRONMENT
  // The registers push only into a queue with room and pop only a valid record. Everything else
  // the engines and the sample path send is left free.
  logic in_reset = 1'b1;

  always_ff @(posedge clk) in_reset <= 1'b0;

  always_comb begin
    if (in_reset) assume (!rst_n);
    if (push) assume (!cmd.full);
    if (compl_pop) assume (cmd.compl_valid);
  end

  // Counts, sample indices and EP values only steer single commands, so they are kept small.
  always_comb begin
    assume (wait_timeout < 32'd4);
    assume (lease_timeout < 32'd4);
    assume (push_param[31:8] == '0);
    assume (sample_index == '0);
    assume (solve_ep == '0);
  end

  // The tag carries the slot in its top two bits and the slot's push number below them.
  logic [CHANNELS:0][5:0] push_number_q;
  logic [1:0] push_slot;

  assign push_slot = (push_channel < CMD_CHANNEL_W'(CHANNELS)) ? 2'(push_channel) : 2'(CHANNELS);

  always_ff @(posedge clk) begin
    if (!rst_n) push_number_q <= '0;
    else if (push) push_number_q[push_slot] <= push_number_q[push_slot] + 1'b1;
  end

  assign cmd.push = push;
  assign cmd.cmd = '{
          tag: {push_slot, push_number_q[push_slot]},
          opcode: push_opcode,
          channel: push_channel,
          arg: push_arg,
          param: push_param
      };
  assign cmd.compl_pop = compl_pop;

  assign cfg.glob = '{
          conv_threshold: '0,
          singular_threshold: '0,
          verify_margin: '0,
          verify_floor: '0,
          ep_peak: '0,
          align_min_peak: '0,
          wait_timeout: wait_timeout,
          lease_timeout: lease_timeout,
          align_corr_len: '0
      };
  assign cfg.chan = '0;

  assign bank.armed = '0;
  assign bank.tag_issued = tag_issued;
  assign bank.sample_index = sample_index;
  assign bank.lut_swapped = lut_swapped;
  assign bank.poly_swapped = poly_swapped;
  assign bank.lut_active = '0;
  assign bank.poly_active = '0;

  assign cap_job.ready = job_ready[0];
  assign cap_job.done = job_done[0];
  assign cap_job.status = job_status[0];
  assign cap_job.ep = '0;
  assign cap_job.ep_rose = 1'b0;
  assign cap_job.ep_close = 1'b0;
  assign cap_job.busy = 1'b0;
  assign align_job.ready = job_ready[1];
  assign align_job.done = job_done[1];
  assign align_job.status = job_status[1];
  assign align_job.ep = '0;
  assign align_job.ep_rose = 1'b0;
  assign align_job.ep_close = 1'b0;
  assign align_job.busy = 1'b0;
  assign solve_job.ready = job_ready[2];
  assign solve_job.done = job_done[2];
  assign solve_job.status = job_status[2];
  assign solve_job.ep = solve_ep;
  assign solve_job.ep_rose = solve_ep_rose;
  assign solve_job.ep_close = solve_ep_close;
  assign solve_job.busy = 1'b0;

endmodule

module seq_props
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    localparam int unsigned SLOTS = NUM_CHANNELS + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                          dispatch,
    input hdp_cmd_t                      dispatch_cmd,
    input logic       [             4:0] queue_count,
    input logic       [       SLOTS-1:0] slot_busy,
    input logic       [       SLOTS-1:0] record_taken,
    input hdp_compl_t [       SLOTS-1:0] record,
    input logic                          compl_pushed,
    input logic                          compl_pop,
    input logic                          compl_valid,
    input hdp_compl_t                    compl_head,
    input logic       [             4:0] compl_count,
    input logic       [NUM_CHANNELS-1:0] lease_held
);

  logic reset_seen_q = 1'b0;  // the prover starts from any state, so checks wait for a reset
  logic [SLOTS-1:0] outstanding_q;  // dispatched and not yet written into the FIFO
  logic [SLOTS-1:0][TAG_W-1:0] dispatched_tag_q;
  logic [SLOTS-1:0][5:0] written_number_q;
  logic [SLOTS-1:0][5:0] popped_number_q;
  logic [1:0] dispatch_slot;
  logic [1:0] head_slot;

  assign dispatch_slot = (dispatch_cmd.channel < 4'(NUM_CHANNELS)) ?
      2'(dispatch_cmd.channel) : 2'(NUM_CHANNELS);
  assign head_slot = compl_head.tag[7:6];

  // BOOKKEEPING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
      outstanding_q <= '0;
      written_number_q <= '0;
      popped_number_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (dispatch && dispatch_slot == 2'(s)) begin
          outstanding_q[s] <= 1'b1;
          dispatched_tag_q[s] <= dispatch_cmd.tag;
        end
        if (record_taken[s]) begin
          outstanding_q[s] <= 1'b0;
          written_number_q[s] <= written_number_q[s] + 1'b1;
        end
      end
      if (compl_pop) popped_number_q[head_slot] <= popped_number_q[head_slot] + 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen_q && rst_n) begin
      // at most one lease owner
      assert ((lease_held & (lease_held - 1'b1)) == '0);

      // queue and completion FIFO stay within their depth
      assert (queue_count <= 5'(CMD_QUEUE_DEPTH));
      if (dispatch) assert (queue_count != '0);
      assert (compl_count <= 5'(COMPL_FIFO_DEPTH));
      if (compl_pushed) assert (compl_count < 5'(COMPL_FIFO_DEPTH));
      if (compl_pop) assert (compl_valid);

      for (int s = 0; s < SLOTS; s++) begin
        // a slot holds exactly the one command dispatched to it until its record is written
        assert (slot_busy[s] == outstanding_q[s]);
        if (dispatch && dispatch_slot == 2'(s)) assert (!outstanding_q[s]);
        if (record_taken[s]) begin
          assert (outstanding_q[s]);
          assert (record[s].tag == dispatched_tag_q[s]);
          // records of a slot are written in push order, with no gap and no repeat
          assert (record[s].tag[5:0] == written_number_q[s]);
        end
      end

    end
  end

endmodule

bind hdp_seq seq_props #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_props (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch(dispatch),
    .dispatch_cmd(dispatch_cmd),
    .queue_count(cmd.queue_count),
    .slot_busy({reject_busy_q, ~slot_free}),
    .record_taken(record_taken),
    .record(record),
    .compl_pushed(cmd.compl_pushed),
    .compl_pop(cmd.compl_pop),
    .compl_valid(cmd.compl_valid),
    .compl_head(cmd.compl),
    .compl_count(cmd.compl_count),
    .lease_held(lease_held)
);

