// Cancellation pulse taps of one CFR stage, read as a unit impulse until written.
module hdp_cfr_pulse_store
  import hdp_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        write_en,
    input  logic    [     CFR_TAP_W-1:0]                write_tap,
    input  hdp_iq_t                                     write_data,
    input  logic    [CFR_GENERATORS-1:0][CFR_TAP_W-1:0] read_tap,
    output hdp_iq_t [CFR_GENERATORS-1:0]                read_data,
    output hdp_iq_t                                     tap0,
    output hdp_iq_t                                     tap1,
    output hdp_iq_t                                     tap2
);

  localparam int unsigned CENTRE = CFR_TAPS / 2;
  localparam hdp_iq_t UNIT = '{q: '0, i: SAMPLE_W'(1) << (SAMPLE_FRAC - 1)};

  hdp_iq_t taps[CFR_TAPS];
  logic identity;

  function automatic hdp_iq_t tap_value(input logic [CFR_TAP_W-1:0] index);
    logic [CFR_TAP_W-1:0] safe;
    // Clamp so that no read can index past the last tap.
    safe = (int'(index) < CFR_TAPS) ? index : CFR_TAP_W'(CFR_TAPS - 1);
    if (int'(index) >= CFR_TAPS) return '0;
    if (identity) return (int'(index) == CENTRE) ? UNIT : '0;
    return taps[safe];
  endfunction

  // WRITES
  always_ff @(posedge clk) begin
    if (write_en && int'(write_tap) < CFR_TAPS) taps[write_tap] <= write_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) identity <= 1'b1;
    else if (write_en && int'(write_tap) < CFR_TAPS) identity <= 1'b0;
  end

  // READS
  always_comb begin
    for (int g = 0; g < CFR_GENERATORS; g++) begin
      read_data[g] = tap_value(read_tap[g]);
    end
    tap0 = tap_value(CFR_TAP_W'(0));
    tap1 = tap_value(CFR_TAP_W'(1));
    tap2 = tap_value(CFR_TAP_W'(2));
  end

endmodule
