// Input register of one channel, with the valid-sample counter and the commit tagger.
module hdp_ingress
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned WIDE_MODE = 0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                   [2*SAMPLE_W-1:0] s_axis_tdata,   // {q, i}
    input  logic                                    s_axis_tvalid,
    output logic                                    s_axis_tready,
    input  logic                                    tdd_tx_on,
           hdp_cfg_if.unit                          cfg,
           hdp_bank_if.ingress                      bank,
           hdp_ingress_link_if.src                  link_out,
           hdp_ingress_link_if.dst                  link_in,
           hdp_sample_if.src                        out
);

  if (CHANNEL >= NUM_CHANNELS) begin : g_channel_check
    $error("hdp_ingress CHANNEL out of range");
  end

  // READY
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // Gated by rst_n as well, so no transfer is taken in the first cycle of a reset.
  assign s_axis_tready = ready_q && rst_n;

  // LANE SOURCES
  localparam bit PAIRED = (WIDE_MODE != 0) && ((CHANNEL ^ 1) < NUM_CHANNELS);
  localparam bit ODD_LANE = (CHANNEL % LANES) == 1;

  logic wide;
  logic flush;
  logic beat_valid;
  logic beat_tdd;
  logic arm;
  hdp_commit_at_e arm_at;
  logic [SAMPLE_INDEX_W-1:0] arm_sample;
  logic arm_lut;
  logic arm_poly;
  logic disarm;

  assign link_out.tvalid = s_axis_tvalid;
  assign link_out.tdd = tdd_tx_on;

  if (PAIRED && ODD_LANE) begin : g_odd
    localparam int unsigned EVEN = CHANNEL - 1;

    assign wide = cfg.wide[CHANNEL];
    assign flush = cfg.flush[CHANNEL];

    // While the pair is wide the odd lane takes the beat qualifiers and the commit entries of the
    // even lane. The qualifiers come straight from the even lane's inputs, so the path starts at
    // a block input as it does in the even lane.
    assign beat_valid = wide ? link_in.tvalid : s_axis_tvalid;
    assign beat_tdd = wide ? link_in.tdd : tdd_tx_on;
    assign arm = wide ? bank.arm[EVEN] : bank.arm[CHANNEL];
    assign arm_at = wide ? bank.arm_at[EVEN] : bank.arm_at[CHANNEL];
    assign arm_sample = wide ? bank.arm_sample[EVEN] : bank.arm_sample[CHANNEL];
    assign arm_lut = wide ? bank.arm_lut[EVEN] : bank.arm_lut[CHANNEL];
    assign arm_poly = wide ? bank.arm_poly[EVEN] : bank.arm_poly[CHANNEL];
    assign disarm = wide ? bank.disarm[EVEN] : bank.disarm[CHANNEL];
  end else begin : g_own
    if (PAIRED) begin : g_even
      assign wide  = cfg.wide[CHANNEL];
      assign flush = cfg.flush[CHANNEL];
    end else begin : g_single
      assign wide  = 1'b0;
      assign flush = 1'b0;
    end

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_link;
    assign unused_link = ^{link_in.tvalid, link_in.tdd};
    /* verilator lint_on UNUSEDSIGNAL */

    assign beat_valid = s_axis_tvalid;
    assign beat_tdd = tdd_tx_on;
    assign arm = bank.arm[CHANNEL];
    assign arm_at = bank.arm_at[CHANNEL];
    assign arm_sample = bank.arm_sample[CHANNEL];
    assign arm_lut = bank.arm_lut[CHANNEL];
    assign arm_poly = bank.arm_poly[CHANNEL];
    assign disarm = bank.disarm[CHANNEL];
  end

  // COMMIT ARMING
  logic armed_q;
  hdp_commit_at_e at_q;
  logic [SAMPLE_INDEX_W-1:0] target_q;
  logic swap_lut_q;
  logic swap_poly_q;
  logic [SAMPLE_INDEX_W-1:0] count_q;
  logic tdd_last_q;
  logic accept;
  logic take;  // accepted and kept, a flush drops the sample
  logic sample_due;
  logic due;
  logic fire;

  assign accept = beat_valid && s_axis_tready;
  assign take   = accept && !flush;

  // SAMPLE TARGET
  // A wide lane compares beat indices. For an odd T the even lane tags the cycle after the beat,
  // valid or gap, so its sample of that beat (T - 1) still uses the old bank.
  if (PAIRED) begin : g_target
    logic beat_hit;
    logic defer;
    logic defer_q;

    assign beat_hit = take && count_q[SAMPLE_INDEX_W-1:1] == target_q[SAMPLE_INDEX_W-1:1];
    assign defer = wide && !ODD_LANE && target_q[0];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        defer_q <= 1'b0;
      end else begin
        defer_q <= armed_q && at_q == AT_SAMPLE && defer && beat_hit && !disarm && !arm;
      end
    end

    always_comb begin
      if (!wide) sample_due = take && count_q == target_q;
      else if (defer) sample_due = defer_q;
      else sample_due = beat_hit;
    end
  end else begin : g_target_narrow
    assign sample_due = take && count_q == target_q;
  end

  always_comb begin
    unique case (at_q)
      AT_NOW: due = 1'b1;
      AT_SAMPLE: due = sample_due;
      AT_NEXT_TDD: due = beat_tdd && !tdd_last_q;
      default: due = 1'b0;
    endcase
  end

  assign fire = armed_q && due && !disarm && !arm;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      armed_q     <= 1'b0;
      at_q        <= AT_NOW;
      target_q    <= '0;
      swap_lut_q  <= 1'b0;
      swap_poly_q <= 1'b0;
    end else if (arm) begin
      armed_q     <= 1'b1;
      at_q        <= arm_at;
      target_q    <= arm_sample;
      swap_lut_q  <= arm_lut;
      swap_poly_q <= arm_poly;
    end else if (fire || disarm) begin
      armed_q <= 1'b0;
    end
  end

  // SAMPLE COUNTER AND TDD HISTORY
  // A wide lane counts the samples of the transmitter, two per beat, from its own parity.
  logic [SAMPLE_INDEX_W-1:0] count_step;
  logic [SAMPLE_INDEX_W-1:0] count_start;

  assign count_step  = wide ? SAMPLE_INDEX_W'(LANES) : SAMPLE_INDEX_W'(1);
  assign count_start = SAMPLE_INDEX_W'(wide && ODD_LANE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q    <= '0;
      tdd_last_q <= 1'b0;
    end else if (flush) begin
      count_q    <= count_start;
      tdd_last_q <= 1'b0;
    end else begin
      if (take) count_q <= count_q + count_step;
      tdd_last_q <= beat_tdd;
    end
  end

  // INPUT REGISTER
  logic tag_issued_q;

  always_ff @(posedge clk) begin
    out.data <= take ? hdp_iq_t'(s_axis_tdata) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out.side     <= '0;
      tag_issued_q <= 1'b0;
    end else begin
      out.side.valid     <= take;
      out.side.tdd       <= beat_tdd;
      out.side.swap_lut  <= fire && swap_lut_q;
      out.side.swap_poly <= fire && swap_poly_q;
      tag_issued_q       <= fire;
    end
  end

  assign bank.armed[CHANNEL]        = armed_q;
  assign bank.tag_issued[CHANNEL]   = tag_issued_q;
  assign bank.sample_index[CHANNEL] = count_q;

endmodule
