// Assertions on the crest-factor reduction, bound into every hdp_cfr.
module hdp_cfr_chk
  import hdp_pkg::*;
#(
    parameter int unsigned LINE_DELAY = 35
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input hdp_side_t                                                     in_side,
    input hdp_side_t                                                     out_side,
    input logic      [          31:0]                                    skipped_count,
    input logic      [CFR_STAGES-1:0]                                    peak,
    input logic      [CFR_STAGES-1:0][CFR_GENERATORS-1:0]                busy,
    input logic      [CFR_STAGES-1:0][CFR_GENERATORS-1:0]                start,
    input logic      [CFR_STAGES-1:0]                                    skipped,
    input logic      [CFR_STAGES-1:0]                                    request,
    input hdp_iq_t   [CFR_STAGES-1:0]                                    line_in,
    input hdp_iq_t   [CFR_STAGES-1:0]                                    line_out,
    input logic      [CFR_STAGES-1:0]                                    pulse_write,
    input logic      [ CFR_TAP_W-1:0]                                    pulse_tap,
    input hdp_iq_t                                                       pulse_data,
    input logic      [CFR_STAGES-1:0][CFR_GENERATORS-1:0][CFR_TAP_W-1:0] read_tap,
    input hdp_iq_t   [CFR_STAGES-1:0][CFR_GENERATORS-1:0]                read_data,
    input logic      [CFR_STAGES-1:0]                                    store_identity
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned QUIET_W = 3;
  localparam int unsigned QUIET_MIN = 3;  // cycles from a tap write until every read sees it
  localparam int unsigned CENTRE = CFR_TAPS / 2;
  localparam int unsigned FIRST_RAM_TAP = 3;
  localparam hdp_iq_t UNIT = '{q: '0, i: SAMPLE_W'(1) << (SAMPLE_FRAC - 1)};

  logic [AGE_W-1:0] age;  // cycles since reset, saturating at LAT_CFR
  logic armed;  // a reset has been seen
  hdp_side_t expected[LAT_CFR];
  hdp_iq_t [CFR_STAGES-1:0] line_expected[LINE_DELAY];
  hdp_iq_t taps[CFR_STAGES][CFR_TAPS];
  logic [CFR_TAPS-1:0] recorded[CFR_STAGES];  // taps written since reset
  logic [CFR_TAPS-1:0] settled[CFR_STAGES][QUIET_MIN];  // the record of 1 to QUIET_MIN cycles ago
  logic [CFR_STAGES-1:0] filled;  // a write to pulse_tap completes the record
  logic [CFR_STAGES-1:0] identity;
  logic [QUIET_W-1:0] quiet[CFR_STAGES];  // cycles since the last tap write, saturating

  // The checker is never synthesized, so it alone may start from an initial value.
  // Nothing before the first reset is checked.
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) age <= '0;
    else if (int'(age) < LAT_CFR) age <= age + 1'b1;
  end

  always_ff @(posedge clk) begin
    expected[0] <= in_side;
    for (int k = 1; k < LAT_CFR; k++) begin
      expected[k] <= expected[k-1];
    end
  end

  always_ff @(posedge clk) begin
    line_expected[0] <= line_in;
    for (int k = 1; k < LINE_DELAY; k++) begin
      line_expected[k] <= line_expected[k-1];
    end
  end

  // PULSE SHADOW
  always_ff @(posedge clk) begin
    for (int s = 0; s < CFR_STAGES; s++) begin
      if (pulse_write[s] && int'(pulse_tap) < CFR_TAPS) taps[s][pulse_tap] <= pulse_data;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < CFR_STAGES; s++) begin
      if (!rst_n) begin
        recorded[s] <= '0;
        for (int d = 0; d < QUIET_MIN; d++) settled[s][d] <= '0;
      end else begin
        if (pulse_write[s] && int'(pulse_tap) < CFR_TAPS) recorded[s][pulse_tap] <= 1'b1;
        settled[s][0] <= recorded[s];
        for (int d = 1; d < QUIET_MIN; d++) settled[s][d] <= settled[s][d-1];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < CFR_STAGES; s++) begin
      filled[s] = (recorded[s] | (CFR_TAPS'(1) << pulse_tap)) == '1;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < CFR_STAGES; s++) begin
      if (!rst_n) identity[s] <= 1'b1;
      else if (pulse_write[s] && int'(pulse_tap) < CFR_TAPS && filled[s]) identity[s] <= 1'b0;
      if (!rst_n) quiet[s] <= '1;
      else if (pulse_write[s]) quiet[s] <= '0;
      else if (quiet[s] != '1) quiet[s] <= quiet[s] + 1'b1;
    end
  end

  // LATENCY AND SIDEBAND
  a_side_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
                   int'(age) == LAT_CFR |-> out_side == expected[LAT_CFR-1]);

  a_side_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) int'(age) < LAT_CFR |-> out_side == '0);

  // SHARED DELAY LINE
  a_line_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
                   int'(age) >= LINE_DELAY |-> line_out == line_expected[LINE_DELAY-1]);

  // SHARED EXCESS
  // The slot schedule serves a request at most one cycle late only if no stage requests in two
  // adjacent cycles.
  for (genvar s = 0; s < CFR_STAGES; s++) begin : g_request
    a_request_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) request[s] |=> !request[s]);
  end

  // GENERATORS
  for (genvar s = 0; s < CFR_STAGES; s++) begin : g_stage
    a_start_onehot :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(start[s]));

    a_start_free :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) (start[s] & busy[s]) == '0);

    a_start_needs_peak :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) start[s] != '0 |-> peak[s]);

    a_peak_served :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) peak[s] && busy[s] != '1 |-> start[s] != '0);

    a_skip_when_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) peak[s] && busy[s] == '1 |-> skipped[s]);

    a_skip_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) skipped[s] |-> peak[s] && busy[s] == '1);

    a_busy_count :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) $countones(
        busy[s]
    ) + $countones(
        start[s]
    ) <= CFR_GENERATORS);

    for (genvar g = 0; g < CFR_GENERATORS; g++) begin : g_gen
      logic tap_checked;
      logic tap_live;  // read from the written pulse
      logic tap_known;
      hdp_iq_t tap_expected;

      a_pulse_length :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
                       start[s][g] |=> busy[s][g] [* CFR_TAPS - 1] ##1 !busy[s][g]);

      // The register files deliver each tap from a read up to three cycles old.
      assign tap_checked = busy[s][g] && int'(quiet[s]) >= QUIET_MIN &&
          int'(read_tap[s][g]) >= FIRST_RAM_TAP && int'(read_tap[s][g]) < CFR_TAPS;
      always_comb begin
        if (!identity[s]) tap_expected = taps[s][read_tap[s][g]];
        else if (int'(read_tap[s][g]) == CENTRE) tap_expected = UNIT;
        else tap_expected = '0;
      end

      a_tap_read :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
                       tap_checked |-> read_data[s][g] == tap_expected);

      // A tap whose only write is younger than the macro read path can still come out of the
      // macro with the contents from before reset.
      assign tap_live = busy[s][g] && !store_identity[s] && int'(read_tap[s][g]) < CFR_TAPS;

      a_tap_written :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
                       tap_live |-> settled[s][QUIET_MIN-1][read_tap[s][g]]);

      assign tap_known = !$isunknown(read_data[s][g]);

      a_tap_known :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) tap_live |-> tap_known);
    end

    a_identity_record :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
                     !store_identity[s] |-> recorded[s] == '1);
  end

  // SKIPPED COUNT
  a_skip_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $past(
      rst_n
  ) |-> skipped_count >= $past(
      skipped_count
  ));

  a_skip_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $past(
      rst_n
  ) && $past(
      skipped_count
  ) < 32'hFFFF_FFF0 |-> skipped_count - $past(
      skipped_count
  ) <= CFR_STAGES);

endmodule

bind hdp_cfr hdp_cfr_chk #(
    .LINE_DELAY(LINE_DELAY)
) u_cfr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_side       (in.side),
    .out_side      (out.side),
    .skipped_count (skipped_count),
    .peak          ({g_stage[1].u_stage.peak_aligned, g_stage[0].u_stage.peak_aligned}),
    .busy          ({g_stage[1].u_stage.busy, g_stage[0].u_stage.busy}),
    .start         ({g_stage[1].u_stage.start, g_stage[0].u_stage.start}),
    .skipped       (skipped),
    .request       (u_excess.request),
    .line_in       (line_in),
    .line_out      (line_out),
    .pulse_write   ({g_stage[1].u_stage.pulse_write, g_stage[0].u_stage.pulse_write}),
    .pulse_tap     (pulse_wr.tap),
    .pulse_data    (pulse_wr.data),
    .read_tap      ({g_stage[1].u_stage.read_tap, g_stage[0].u_stage.read_tap}),
    .read_data     ({g_stage[1].u_stage.read_data, g_stage[0].u_stage.read_data}),
    .store_identity({g_stage[1].u_stage.u_store.identity, g_stage[0].u_stage.u_store.identity})
);
