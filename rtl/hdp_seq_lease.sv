// Capture buffer lease, its round-robin grant and timeout, and the buffer tag.
module hdp_seq_lease
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] lease_timeout,

    // requests and releases from the slots
    input  logic [NUM_CHANNELS-1:0] request,
    input  logic [NUM_CHANNELS-1:0] request_capture,  // the request will capture into the buffer
    input  logic [NUM_CHANNELS-1:0] release_lease,
    output logic [NUM_CHANNELS-1:0] grant,            // in the cycle the lease passes to the slot
    output logic [NUM_CHANNELS-1:0] held,

    // activity for the timeout and the fault release
    input logic [NUM_CHANNELS-1:0] buffer_active,  // buffer command queued or running
    input logic [NUM_CHANNELS-1:0] fault,
    input logic [NUM_CHANNELS-1:0] engine_owned,   // an engine runs or holds a job of the channel

    // buffer tag updates
    input logic          [NUM_CHANNELS-1:0] capture_ok,
    input logic          [NUM_CHANNELS-1:0] capture_failed,
    input logic          [NUM_CHANNELS-1:0] align_ok,
    input logic          [NUM_CHANNELS-1:0] align_failed,
    input logic          [NUM_CHANNELS-1:0] clear,
    input hdp_versions_t [NUM_CHANNELS-1:0] versions,

    output logic          [NUM_CHANNELS-1:0] capture_valid,
    output logic          [NUM_CHANNELS-1:0] capture_aligned,
    output hdp_versions_t                    capture_versions
);

  localparam int unsigned INDEX_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1;

  logic lease_valid_q;
  logic [INDEX_W-1:0] owner_q;
  logic [31:0] idle_count_q;

  logic [NUM_CHANNELS-1:0] owner_onehot;
  logic owner_active;
  logic owner_release;
  logic others_waiting;
  logic timed_out;
  logic fault_release;
  logic lease_free;
  logic pick_valid;
  logic [INDEX_W-1:0] pick;
  logic granting;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_owner
    assign owner_onehot[c] = lease_valid_q && (owner_q == INDEX_W'(c));
  end

  assign held = owner_onehot;

  // RELEASE
  // A request from the owner itself is a new capture, which ends the current lease first.
  assign owner_active = |(owner_onehot & buffer_active);
  assign others_waiting = |(request & ~owner_onehot);
  assign timed_out = lease_valid_q && !owner_active && (idle_count_q == '0) && others_waiting;
  assign fault_release = |(owner_onehot & fault & ~engine_owned);
  assign owner_release = |(owner_onehot & (release_lease | request | clear)) || timed_out ||
      fault_release;
  assign lease_free = !lease_valid_q || owner_release;

  // GRANT
  hdp_seq_rr #(
      .N(NUM_CHANNELS)
  ) u_rr (
      .req  (request),
      .last (owner_q),
      .valid(pick_valid),
      .index(pick)
  );

  assign granting = lease_free && pick_valid;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_grant
    assign grant[c] = granting && (pick == INDEX_W'(c));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lease_valid_q <= 1'b0;
      owner_q       <= '0;
    end else if (granting) begin
      lease_valid_q <= 1'b1;
      owner_q       <= pick;
    end else if (owner_release) begin
      lease_valid_q <= 1'b0;
    end
  end

  // TIMEOUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (!lease_valid_q || owner_active || granting) begin
      idle_count_q <= lease_timeout;
    end else if (idle_count_q != '0) begin
      idle_count_q <= idle_count_q - 1'b1;
    end
  end

  // BUFFER TAG
  logic tag_valid_q;
  logic tag_aligned_q;
  logic [INDEX_W-1:0] tag_channel_q;
  hdp_versions_t tag_versions_q;
  logic [NUM_CHANNELS-1:0] tag_onehot;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_tag
    assign tag_onehot[c] = tag_valid_q && (tag_channel_q == INDEX_W'(c));
  end

  // Only the owner runs buffer jobs, so its events are the only ones that can set the tag.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q   <= 1'b0;
      tag_aligned_q <= 1'b0;
      tag_channel_q <= '0;
    end else begin
      if (|(tag_onehot & clear)) begin
        tag_valid_q   <= 1'b0;
        tag_aligned_q <= 1'b0;
      end
      if (granting && request_capture[pick]) begin
        tag_valid_q   <= 1'b0;
        tag_aligned_q <= 1'b0;
      end
      if (|(owner_onehot & capture_failed)) begin
        tag_valid_q <= 1'b0;
      end
      if (|(owner_onehot & capture_ok)) begin
        tag_valid_q   <= 1'b1;
        tag_aligned_q <= 1'b0;
        tag_channel_q <= owner_q;
      end
      if (|(owner_onehot & align_ok)) tag_aligned_q <= 1'b1;
      if (|(owner_onehot & align_failed)) tag_aligned_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (|(owner_onehot & capture_ok)) tag_versions_q <= versions[owner_q];
  end

  assign capture_valid = tag_onehot;
  assign capture_aligned = tag_onehot & {NUM_CHANNELS{tag_aligned_q}};
  assign capture_versions = tag_versions_q;

endmodule
