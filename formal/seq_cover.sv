// States the sequencer proof must reach: full queue, full FIFO, lease timeout and hand-over, a commit.
module seq_cover
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    localparam int unsigned SLOTS = NUM_CHANNELS + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          full,
    input logic       [             4:0] compl_count,
    input logic       [       SLOTS-1:0] record_valid,
    input logic       [       SLOTS-1:0] record_taken,
    input logic       [NUM_CHANNELS-1:0] lease_held,
    input logic                          timed_out,
    input logic       [NUM_CHANNELS-1:0] fault,
    input logic       [NUM_CHANNELS-1:0] owned_any
);

  logic [NUM_CHANNELS-1:0] held_prev_q;
  logic timed_out_q;

  always_ff @(posedge clk) begin
    held_prev_q <= lease_held;
    timed_out_q <= timed_out && rst_n;
  end

  always_comb begin
    if (rst_n) begin
      cover (full);
      cover (compl_count == 5'(COMPL_FIFO_DEPTH) && (record_valid & ~record_taken) != '0);
      cover (record_taken[NUM_CHANNELS]);
      cover (timed_out_q && lease_held != '0 && lease_held != held_prev_q);
      cover (held_prev_q != '0 && lease_held != '0 && held_prev_q != lease_held);
      cover ((lease_held & fault & owned_any) != '0);
    end
  end

endmodule

bind hdp_seq seq_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .full(cmd.full),
    .compl_count(cmd.compl_count),
    .record_valid(record_valid),
    .record_taken(record_taken),
    .lease_held(lease_held),
    .timed_out(u_lease.timed_out),
    .fault(fault),
    .owned_any(owned_any)
);

module seq_slot_cover (
    input logic rst_n,
    input logic commit_applied
);

  always_comb begin
    if (rst_n) cover (commit_applied);
  end

endmodule

bind hdp_seq_slot seq_slot_cover u_cover (
    .rst_n(rst_n),
    .commit_applied(commit_applied)
);
