// Assertions on the crest-factor reduction, bound into every hdp_cfr.
module hdp_cfr_chk
  import hdp_pkg::*;
#(
    parameter int unsigned LINE_DELAY = 35,
    parameter int unsigned WIDE_LINE_DELAY = 21,
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic wide,
    input logic [CFR_STAGES-1:0] partner_peak,
    input logic [CFR_STAGES-1:0] partner_aligned,
    input logic [CFR_STAGES-1:0] early_peak,  // cycle 10
    input logic served_partner,  // cycle 10
    input logic [CFR_STAGES-1:0][CFR_GENERATORS-1:0] read_busy,
    input hdp_side_t in_side,
    input hdp_side_t out_side,
    input logic [31:0] skipped_count,
    input logic [CFR_STAGES-1:0] peak,
    input logic [CFR_STAGES-1:0][CFR_GENERATORS-1:0] busy,
    input logic [CFR_STAGES-1:0][CFR_GENERATORS-1:0] start,
    input logic [CFR_STAGES-1:0] skipped,
    input logic [CFR_STAGES-1:0] request,
    input hdp_iq_t [CFR_STAGES-1:0] line_in,
    input hdp_iq_t [CFR_STAGES-1:0] line_out,
    input logic [CFR_STAGES-1:0] pulse_write,
    input logic [CFR_TAP_W-1:0] pulse_tap,
    input hdp_iq_t pulse_data,
    input logic [CFR_STAGES-1:0][CFR_GENERATORS-1:0][CFR_TAP_W-1:0] read_tap,
    input hdp_iq_t [CFR_STAGES-1:0][CFR_GENERATORS-1:0] read_data,
    input logic [CFR_STAGES-1:0] store_identity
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
  int unsigned latency;
  int unsigned line_delay;
  logic [31:0] beat;  // cycles since reset
  logic [31:0] taken_at[CFR_STAGES][CFR_GENERATORS];  // sample of the last peak taken, wide
  logic [CFR_GENERATORS-1:0] taken[CFR_STAGES];
  logic [CFR_STAGES-1:0][CFR_GENERATORS-1:0] wide_free;  // by the rule in samples
  logic [CFR_STAGES-1:0][31:0] wide_sample;  // sample of the peak at cycle 11
  logic [CFR_STAGES-1:0] wide_peak;

  // The checker is never synthesized, so it alone may start from an initial value.
  // Nothing before the first reset is checked.
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  assign latency = wide ? LAT_CFR_WIDE : LAT_CFR;
  assign line_delay = wide ? WIDE_LINE_DELAY : LINE_DELAY;

  always_ff @(posedge clk) begin
    if (!rst_n) age <= '0;
    else if (int'(age) < LAT_CFR) age <= age + 1'b1;
  end

  // WIDE ALLOCATION SHADOW
  // A generator pair that takes peak q is free again for peak q + 63, counted in samples of the
  // combined sequence.
  always_ff @(posedge clk) begin
    if (!rst_n) beat <= '0;
    else beat <= beat + 1'b1;
  end

  always_comb begin
    for (int s = 0; s < CFR_STAGES; s++) begin
      wide_peak[s]   = peak[s] || partner_aligned[s];
      wide_sample[s] = 2 * (beat - 32'(11)) + 32'((LANE == 1) ? peak[s] : partner_aligned[s]);
      for (int g = 0; g < CFR_GENERATORS; g++) begin
        wide_free[s][g] = !taken[s][g] || taken_at[s][g] + 32'(CFR_TAPS) <= wide_sample[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < CFR_STAGES; s++) begin
      if (!rst_n) taken[s] <= '0;
      for (int g = 0; g < CFR_GENERATORS; g++) begin
        if (rst_n && start[s][g]) begin
          taken[s][g] <= 1'b1;
          taken_at[s][g] <= wide_sample[s];
        end
      end
    end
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
  // The flush of a mode change is a one-cycle reset, which has ended when the disable condition
  // is looked at, so the sampled rst_n also guards the cycle of the flush itself. In that cycle
  // the new mode is already in force while the pipeline still holds the old one.
  a_side_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
                   rst_n && int'(age) >= latency |-> out_side == expected[latency-1]);

  a_side_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
                   rst_n && int'(age) < latency |-> out_side == '0);

  // SHARED DELAY LINE
  a_line_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
                   rst_n && int'(age) >= line_delay |-> line_out == line_expected[line_delay-1]);

  // SHARED EXCESS
  // The slot schedule serves a request at most one cycle late only if no stage requests in two
  // adjacent cycles. In wide mode each stage has a path of its own, which takes one request a
  // beat, and it must serve the lane that holds the peak.
  for (genvar s = 0; s < CFR_STAGES; s++) begin : g_request
    a_request_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || wide) request[s] |=> !request[s]);

    a_wide_one_peak_per_beat :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || !wide)
                     !(early_peak[s] && partner_peak[s]));
  end

  a_wide_served_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || !wide)
                   early_peak[LANE] || partner_peak[LANE] |-> served_partner == partner_peak[LANE]);

  // GENERATORS
  for (genvar s = 0; s < CFR_STAGES; s++) begin : g_stage
    a_start_onehot :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(start[s]));

    a_start_free :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || wide) (start[s] & busy[s]) == '0);

    a_start_needs_peak :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || wide) start[s] != '0 |-> peak[s]);

    a_peak_served :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || wide) peak[s] && busy[s] != '1 |-> start[s] != '0);

    a_skip_when_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || wide) peak[s] && busy[s] == '1 |-> skipped[s]);

    a_skip_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || wide) skipped[s] |-> peak[s] && busy[s] == '1);

    a_busy_count :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || wide) $countones(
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
      assert property (@(posedge clk) disable iff (!rst_n || !armed || wide)
                       start[s][g] |=> busy[s][g] [* CFR_TAPS - 1] ##1 !busy[s][g]);

      // The register files deliver each tap from a read up to three cycles old.
      assign tap_checked = read_busy[s][g] && int'(quiet[s]) >= QUIET_MIN &&
          int'(read_tap[s][g]) >= FIRST_RAM_TAP && int'(read_tap[s][g]) < CFR_TAPS;
      always_comb begin
        if (!identity[s]) tap_expected = taps[s][read_tap[s][g]];
        else if (int'(read_tap[s][g]) == CENTRE) tap_expected = UNIT;
        else tap_expected = '0;
      end

      a_tap_read :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
                       rst_n && tap_checked |-> read_data[s][g] == tap_expected);

      // A tap whose only write is younger than the macro read path can still come out of the
      // macro with the contents from before reset.
      assign tap_live = read_busy[s][g] && !store_identity[s] && int'(read_tap[s][g]) < CFR_TAPS;

      a_tap_written :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
                       rst_n && tap_live |-> settled[s][QUIET_MIN-1][read_tap[s][g]]);

      assign tap_known = !$isunknown(read_data[s][g]);

      a_tap_known :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) rst_n && tap_live |-> tap_known);
    end

    a_wide_start_free :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || !wide)
                     (start[s] & ~wide_free[s]) == '0);

    a_wide_peak_served :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || !wide)
                     wide_peak[s] && wide_free[s] != '0 |-> start[s] != '0);

    a_wide_start_needs_peak :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || !wide)
                     start[s] != '0 |-> wide_peak[s]);

    a_wide_skip_when_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || !wide)
                     peak[s] && wide_free[s] == '0 |-> skipped[s]);

    a_wide_skip_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed || !wide)
                     skipped[s] |-> peak[s] && wide_free[s] == '0);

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
    .LINE_DELAY     (LINE_DELAY),
    .WIDE_LINE_DELAY(WIDE_LINE_DELAY),
    .LANE           (LANE)
) u_cfr_chk (
    .clk            (clk),
    .rst_n          (clear_n),
    .wide           (wide),
    .partner_peak   (link_in.peak),
    .partner_aligned(link_in.peak_aligned),
    .early_peak     (own_peak),
    .served_partner (u_excess.slot_line[6].partner),
    .read_busy      ({g_stage[1].u_stage.read_busy, g_stage[0].u_stage.read_busy}),
    .in_side        (in.side),
    .out_side       (out.side),
    .skipped_count  (skipped_count),
    .peak           ({g_stage[1].u_stage.peak_aligned, g_stage[0].u_stage.peak_aligned}),
    .busy           ({g_stage[1].u_stage.busy, g_stage[0].u_stage.busy}),
    .start          ({g_stage[1].u_stage.start, g_stage[0].u_stage.start}),
    .skipped        (skipped),
    .request        (u_excess.request),
    .line_in        (line_in),
    .line_out       (line_out),
    .pulse_write    ({g_stage[1].u_stage.pulse_write, g_stage[0].u_stage.pulse_write}),
    .pulse_tap      (pulse_wr.tap),
    .pulse_data     (pulse_wr.data),
    .read_tap       ({g_stage[1].u_stage.read_tap, g_stage[0].u_stage.read_tap}),
    .read_data      ({g_stage[1].u_stage.read_data, g_stage[0].u_stage.read_data}),
    .store_identity ({g_stage[1].u_stage.u_store.identity, g_stage[0].u_stage.u_store.identity})
);
