// Directed environment for the deep covers of VERIFY: commands for channel 0 only, no trip.
module seq_cover_env
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNELS = 2
) (
    input logic                            push,
    input logic        [CMD_CHANNEL_W-1:0] push_channel,
    input logic        [     CHANNELS-1:0] plim_trip
);

  // A state reached under these assumptions is also reached without them.
  always_comb begin
    assume (plim_trip == '0);
    if (push) assume (push_channel == '0);
  end

endmodule

bind seq_wrap seq_cover_env #(
    .CHANNELS(CHANNELS)
) u_cover_env (
    .push(push),
    .push_channel(push_channel),
    .plim_trip(plim_trip)
);

module seq_verify_cover
  import hdp_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic        rst_n,
    input hdp_opcode_e opcode,
    input logic        rollback_applied,
    input logic        verified
);

  if (CHANNEL == 0) begin : g_channel
    always_comb begin
      if (rst_n) begin
        cover (rollback_applied && opcode == OP_VERIFY);
        cover (verified && opcode == OP_VERIFY);
      end
    end
  end

endmodule

bind hdp_seq_slot seq_verify_cover #(
    .CHANNEL(CHANNEL)
) u_verify_cover (
    .rst_n(rst_n),
    .opcode(cmd_q.opcode),
    .rollback_applied(rollback_applied),
    .verified(verified)
);
