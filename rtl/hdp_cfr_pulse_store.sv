// Cancellation pulse taps of one CFR stage, read as a unit impulse until every tap is written.
module hdp_cfr_pulse_store
  import hdp_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        wide,        // use the rows of one parity
    input  logic                                        write_en,
    input  logic    [     CFR_TAP_W-1:0]                write_tap,
    input  hdp_iq_t                                     write_data,
    input  logic    [CFR_GENERATORS-1:0]                read_busy,   // generator emitting a pulse
    input  logic    [CFR_GENERATORS-1:0]                read_odd,    // wide: parity of its taps
    input  logic    [CFR_GENERATORS-1:0][CFR_TAP_W-1:0] read_tap,    // tap wanted this cycle
    output hdp_iq_t [CFR_GENERATORS-1:0]                read_data,
    output hdp_iq_t                                     tap0,
    output hdp_iq_t                                     tap1,
    output hdp_iq_t                                     tap2
);

  localparam int unsigned CENTRE = CFR_TAPS / 2;
  localparam hdp_iq_t UNIT = '{q: '0, i: SAMPLE_W'(1) << (SAMPLE_FRAC - 1)};
  localparam int unsigned TAP_BITS = $bits(hdp_iq_t);
  localparam int unsigned FIXED_TAPS = 4;  // taps 0 to 3, read from flops
  localparam int unsigned RAMS = CFR_GENERATORS / 2;  // one ram per pair of generators
  localparam int unsigned ADDR_W = 6;
  localparam logic [ADDR_W-1:0] WIDE_BASE = ADDR_W'(32);  // rows of the wide layout
  localparam int unsigned WIDE_ROWS = 16;  // per parity
  localparam int unsigned WORD_W = 2 * TAP_BITS;  // taps 2w and 2w + 1
  localparam logic [ADDR_W-1:0] FIRST_WORD = ADDR_W'(2);  // taps 4 and 5
  localparam int unsigned SETTLE = 3;  // cycles until a tap write reaches every generator

  hdp_iq_t fixed[FIXED_TAPS];
  logic identity;
  logic [CFR_TAPS-1:0] written;  // taps written since reset
  logic [CFR_TAPS-1:0] write_select;
  logic complete;  // this write fills the record
  logic [SETTLE-1:0] settling;
  logic write_ok;
  logic [ADDR_W-1:0] write_addr;
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] write_mask;
  logic phase;  // which generator of each pair owns the read of this cycle
  logic [ADDR_W-1:0] read_addr[RAMS];
  logic [WORD_W-1:0] read_word[RAMS];
  logic [CFR_GENERATORS-1:0] owned;  // the read of the previous cycle was this generator's
  logic [WORD_W-1:0] held[CFR_GENERATORS];
  hdp_iq_t stored[CFR_GENERATORS];
  logic [CFR_GENERATORS-1:0] upper;  // the wanted tap is the upper half of its word
  logic [CFR_GENERATORS-1:0] from_flops;

  if (CFR_GENERATORS % 2 != 0) begin : g_pair_check
    $error("hdp_cfr_pulse_store: generators are served in pairs");
  end

  // WRITES
  // A wide row holds taps 4w + h and 4w + h + 2 of one parity h, so a generator that steps two
  // taps per beat still reads every other cycle.
  assign write_ok   = write_en && int'(write_tap) < CFR_TAPS;
  assign write_word = {write_data, write_data};

  always_comb begin
    logic half;
    if (wide) begin
      write_addr = WIDE_BASE + ADDR_W'(write_tap[0] ? WIDE_ROWS : 0) + ADDR_W'(write_tap >> 2);
      half = write_tap[1];
    end else begin
      write_addr = ADDR_W'(write_tap >> 1);
      half = write_tap[0];
    end
    write_mask = half ? {{TAP_BITS{1'b1}}, {TAP_BITS{1'b0}}} : {{TAP_BITS{1'b0}}, {TAP_BITS{1'b1}}};
  end

  always_ff @(posedge clk) begin
    if (write_ok && int'(write_tap) < FIXED_TAPS) fixed[write_tap[1:0]] <= write_data;
  end

  // WRITTEN RECORD
  // The flag clears SETTLE cycles after the write that completes the record, because until then
  // a generator can still use the word it read before that write, and the old contents of the
  // last tap were never written.
  assign write_select = write_ok ? CFR_TAPS'(1) << write_tap : '0;
  assign complete = identity && write_ok && &(written | write_select);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written  <= '0;
      settling <= '0;
      identity <= 1'b1;
    end else begin
      written  <= written | write_select;
      settling <= {settling[SETTLE-2:0], complete};
      if (settling[SETTLE-1]) identity <= 1'b0;
    end
  end

  // READ SLOTS
  // Each generator reads one word, two taps, in every other cycle, and uses it over the next
  // two. A free generator keeps reading the first word so that it is ready for a start in
  // either phase. Taps 0 to 3 are needed before the first read can return.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 1'b0;
      owned <= '0;
    end else begin
      phase <= !phase;
      for (int g = 0; g < CFR_GENERATORS; g++) begin
        owned[g] <= (g % 2) == int'(phase);
      end
    end
  end

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    logic [CFR_TAP_W-1:0] owner_tap;
    logic owner_busy;
    logic owner_odd;
    logic [ADDR_W-1:0] wide_word;

    assign owner_tap  = phase ? read_tap[2*r+1] : read_tap[2*r];
    assign owner_busy = phase ? read_busy[2*r+1] : read_busy[2*r];
    assign owner_odd  = phase ? read_odd[2*r+1] : read_odd[2*r];

    // A free generator reads word 1 (taps 4 and 6, or 5 and 7) of the parity of the next
    // peak. No generator then needs more taps from flops than in narrow mode: tap 4 of an even
    // peak in the odd lane comes from a read one or two cycles before the start, and the sample
    // before an even peak is never a peak, so the read two cycles before has the right parity.
    always_comb begin
      if (!owner_busy) wide_word = ADDR_W'(1);
      else wide_word = ADDR_W'(owner_tap >> 2) + 1'b1;
    end

    assign read_addr[r] = wide ? WIDE_BASE + ADDR_W'(owner_odd ? WIDE_ROWS : 0) +
        (wide_word & ADDR_W'(WIDE_ROWS - 1)) :
        owner_busy ? ADDR_W'(owner_tap >> 1) + 1'b1 : FIRST_WORD;

    hdp_cfr_regfile u_ram (
        .clk    (clk),
        .wr_en  (write_ok),
        .wr_addr(write_addr),
        .wr_data(write_word),
        .wr_mask(write_mask),
        .rd_addr(read_addr[r]),
        .rd_data(read_word[r])
    );
  end

  // GENERATOR TAPS
  // The upper tap of a word always comes from the held word. The lower one comes straight from
  // the ram when the word arrives in the cycle it is needed, and from the held word otherwise.
  for (genvar g = 0; g < CFR_GENERATORS; g++) begin : g_gen
    always_ff @(posedge clk) begin
      if (owned[g]) held[g] <= read_word[g/2];
    end

    assign upper[g] = wide ? read_tap[g][1] : read_tap[g][0];

    always_comb begin
      if (upper[g]) stored[g] = held[g][WORD_W-1:TAP_BITS];
      else if (owned[g]) stored[g] = read_word[g/2][TAP_BITS-1:0];
      else stored[g] = held[g][TAP_BITS-1:0];
    end
  end

  // READS
  function automatic hdp_iq_t tap_value(input logic [CFR_TAP_W-1:0] index, input hdp_iq_t value);
    if (int'(index) >= CFR_TAPS) return '0;
    if (identity) return (int'(index) == CENTRE) ? UNIT : '0;
    return value;
  endfunction

  always_comb begin
    for (int g = 0; g < CFR_GENERATORS; g++) begin
      from_flops[g] = int'(read_tap[g]) < FIXED_TAPS;
      if (from_flops[g]) begin
        read_data[g] = tap_value(read_tap[g], fixed[read_tap[g][1:0]]);
      end else begin
        read_data[g] = tap_value(read_tap[g], stored[g]);
      end
    end
    tap0 = tap_value(CFR_TAP_W'(0), fixed[0]);
    tap1 = tap_value(CFR_TAP_W'(1), fixed[1]);
    tap2 = tap_value(CFR_TAP_W'(2), fixed[2]);
  end

endmodule
