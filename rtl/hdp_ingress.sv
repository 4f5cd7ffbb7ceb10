// Input register of one channel, with the valid-sample counter and the commit tagger.
module hdp_ingress
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic               [2*SAMPLE_W-1:0] s_axis_tdata,   // {q, i}
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    input  logic                                tdd_tx_on,
           hdp_bank_if.ingress                  bank,
           hdp_sample_if.src                    out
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

  // COMMIT ARMING
  logic armed_q;
  hdp_commit_at_e at_q;
  logic [SAMPLE_INDEX_W-1:0] target_q;
  logic swap_lut_q;
  logic swap_poly_q;
  logic [SAMPLE_INDEX_W-1:0] count_q;
  logic tdd_last_q;
  logic accept;
  logic due;
  logic fire;

  assign accept = s_axis_tvalid && s_axis_tready;

  always_comb begin
    unique case (at_q)
      AT_NOW: due = 1'b1;
      AT_SAMPLE: due = accept && count_q == target_q;
      AT_NEXT_TDD: due = tdd_tx_on && !tdd_last_q;
      default: due = 1'b0;
    endcase
  end

  assign fire = armed_q && due && !bank.disarm[CHANNEL] && !bank.arm[CHANNEL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      at_q        <= AT_NOW;
      target_q    <= '0;
      swap_lut_q  <= 1'b0;
      swap_poly_q <= 1'b0;
    end else if (bank.arm[CHANNEL]) begin
      armed_q     <= 1'b1;
      at_q        <= bank.arm_at[CHANNEL];
      target_q    <= bank.arm_sample[CHANNEL];
      swap_lut_q  <= bank.arm_lut[CHANNEL];
      swap_poly_q <= bank.arm_poly[CHANNEL];
    end else if (fire || bank.disarm[CHANNEL]) begin
      armed_q <= 1'b0;
    end
  end

  // SAMPLE COUNTER AND TDD HISTORY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q    <= '0;
      tdd_last_q <= 1'b0;
    end else begin
      if (accept) count_q <= count_q + 1'b1;
      tdd_last_q <= tdd_tx_on;
    end
  end

  // INPUT REGISTER
  logic tag_issued_q;

  always_ff @(posedge clk) begin
    out.data <= accept ? hdp_iq_t'(s_axis_tdata) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.side     <= '0;
      tag_issued_q <= 1'b0;
    end else begin
      out.side.valid     <= accept;
      out.side.tdd       <= tdd_tx_on;
      out.side.swap_lut  <= fire && swap_lut_q;
      out.side.swap_poly <= fire && swap_poly_q;
      tag_issued_q       <= fire;
    end
  end

  assign bank.armed[CHANNEL]        = armed_q;
  assign bank.tag_issued[CHANNEL]   = tag_issued_q;
  assign bank.sample_index[CHANNEL] = count_q;

endmodule
