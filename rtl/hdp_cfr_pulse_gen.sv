// One cancellation-pulse generator of a CFR stage.
module hdp_cfr_pulse_gen
  import hdp_pkg::*;
#(
    parameter int unsigned TERM_W = 19,
    parameter int unsigned WIDE_MODE = 0,
    parameter int unsigned LANE = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        wide,
    input  logic                        start,          // take the peak decided this cycle
    input  logic                        start_odd,      // wide: that peak is at an odd sample
    input  logic                        next_odd,       // wide: the peak of the next start is
    input  hdp_iq_t                     excess,         // excess of that peak
    input  hdp_iq_t                     next_excess,    // excess of the following cycle
    input  logic signed [   TERM_W-1:0] tap0_term_i,    // its tap 0 term, computed ahead
    input  logic signed [   TERM_W-1:0] tap0_term_q,
    input  hdp_iq_t                     tap0,
    input  hdp_iq_t                     tap1,
    input  hdp_iq_t                     tap2,
    output logic        [CFR_TAP_W-1:0] read_tap,
    output logic                        read_busy,      // the next tap comes from the store
    output logic                        read_odd,       // wide: parity of the taps being read
    input  hdp_iq_t                     read_data,
    output logic                        busy,
    output logic                        busy_next,      // busy in the next cycle
    output logic                        busy_odd,       // wide: busy for a peak at an odd sample
    output logic                        busy_next_odd,
    output logic signed [   TERM_W-1:0] term_i,         // term for the output sum
    output logic signed [   TERM_W-1:0] term_q
);

  localparam int unsigned COUNT_W = CFR_TAP_W;
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(CFR_TAPS - 1);
  localparam logic [COUNT_W-1:0] WIDE_LAST_COUNT = COUNT_W'(CFR_TAPS / 2);  // beats of a pulse
  localparam logic [CFR_TAP_W-1:0] FIRST_READ = CFR_TAP_W'(3);

  logic [COUNT_W-1:0] count;  // cycles left, zero when free
  hdp_iq_t operand;
  hdp_iq_t tap_r;
  logic signed [TERM_W-1:0] own_i;
  logic signed [TERM_W-1:0] own_q;
  logic [CFR_TAP_W-1:0] narrow_tap;
  hdp_iq_t operand_next;
  hdp_iq_t tap_next;
  logic signed [TERM_W-1:0] term_i_next;
  logic signed [TERM_W-1:0] term_q_next;

  assign busy = count != '0;
  assign busy_next = start || count > COUNT_W'(1);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      narrow_tap <= FIRST_READ;
    end else if (start) begin
      count <= wide ? WIDE_LAST_COUNT : LAST_COUNT;
      narrow_tap <= FIRST_READ;
    end else if (busy) begin
      count <= count - 1'b1;
      narrow_tap <= narrow_tap + 1'b1;
    end
  end

  // TAP AND EXCESS REGISTERS
  // A free generator keeps tap 1 loaded and multiplies the candidate excess, so
  // that its first own product falls in the cycle of the decision. The operand is
  // loaded one cycle ahead (next_excess while free, held while busy) to keep the
  // busy decode and its fan-out out of the multiply cycle.
  always_comb begin
    if (start) operand_next = excess;
    else if (count > COUNT_W'(1)) operand_next = operand;
    else operand_next = next_excess;

    if (start) tap_next = tap2;
    else if (count > COUNT_W'(2)) tap_next = read_data;
    else tap_next = tap1;

    if (start) begin
      term_i_next = tap0_term_i;
      term_q_next = tap0_term_q;
    end else if (busy) begin
      term_i_next = own_i;
      term_q_next = own_q;
    end else begin
      term_i_next = '0;
      term_q_next = '0;
    end
  end

  if (WIDE_MODE != 0) begin : g_wide
    // WIDE SCHEDULE
    // The generator of each lane forms the taps of its own parity, one product per beat from the
    // start cycle: taps 1, 3, .. and 2, 4, .. for an even peak, whose tap 0 term comes from the
    // excess path into the odd lane, and taps 0, 2, .. and 1, 3, .. for an odd peak. A generator
    // can take its next peak in the cycle after its last product.
    localparam int unsigned WIDE_TAP_W = CFR_TAP_W + 1;
    localparam logic [WIDE_TAP_W-1:0] LAST_TAP = WIDE_TAP_W'(CFR_TAPS - 1);

    logic [WIDE_TAP_W-1:0] wide_tap;  // tap loaded for the next product
    logic [WIDE_TAP_W-1:0] first_tap;  // first tap of a pulse that starts next cycle
    hdp_iq_t first_value;
    logic stream;  // this cycle's product continues a pulse
    logic product;
    logic more;  // the next cycle holds a product of the same pulse
    logic product_d;
    logic last_even;  // the last peak taken was at an even sample
    logic [COUNT_W-1:0] count_next;
    logic even_next;
    logic use_tap0;

    always_comb begin
      if (LANE == 0) begin
        first_tap   = next_odd ? WIDE_TAP_W'(0) : WIDE_TAP_W'(1);
        first_value = next_odd ? tap0 : tap1;
      end else begin
        first_tap   = next_odd ? WIDE_TAP_W'(1) : WIDE_TAP_W'(2);
        first_value = next_odd ? tap1 : tap2;
      end
    end

    assign product  = start || stream;
    assign more     = product && wide_tap <= LAST_TAP;
    assign use_tap0 = start && LANE == 1 && !start_odd;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stream    <= 1'b0;
        product_d <= 1'b0;
        last_even <= 1'b0;
        wide_tap  <= '0;
      end else begin
        stream    <= more;
        product_d <= product;
        if (start) last_even <= !start_odd;
        wide_tap <= more ? wide_tap + WIDE_TAP_W'(2) : first_tap + WIDE_TAP_W'(2);
      end
    end

    always_ff @(posedge clk) begin
      if (wide) begin
        operand <= more ? operand : next_excess;
        tap_r   <= more ? read_data : first_value;
      end else begin
        operand <= operand_next;
        tap_r   <= tap_next;
      end
    end

    always_ff @(posedge clk) begin
      if (!wide) begin
        term_i <= term_i_next;
        term_q <= term_q_next;
      end else if (use_tap0) begin
        term_i <= tap0_term_i;
        term_q <= tap0_term_q;
      end else if (product_d) begin
        term_i <= own_i;
        term_q <= own_q;
      end else begin
        term_i <= '0;
        term_q <= '0;
      end
    end

    // The span of a wide pulse is 31 beats from an even peak to the next odd one and 32 beats
    // otherwise, so only the last beat depends on the parity of the new peak.
    always_comb begin
      if (start) count_next = WIDE_LAST_COUNT;
      else if (busy) count_next = count - 1'b1;
      else count_next = count;
      even_next = start ? !start_odd : last_even;
    end

    assign busy_odd = busy && !(count == COUNT_W'(1) && last_even);
    assign busy_next_odd = count_next != '0 && !(count_next == COUNT_W'(1) && even_next);
    assign read_tap = wide ? (wide_tap > LAST_TAP ? CFR_TAP_W'(CFR_TAPS) : wide_tap[CFR_TAP_W-1:0]) :
        narrow_tap;
    assign read_busy = wide ? more : busy;
    assign read_odd = more ? wide_tap[0] : first_tap[0];
  end else begin : g_narrow
    logic unused_wide;

    assign unused_wide = ^{start_odd, next_odd, tap0};
    always_ff @(posedge clk) begin
      operand <= operand_next;
      tap_r   <= tap_next;
      term_i  <= term_i_next;
      term_q  <= term_q_next;
    end

    assign busy_odd = busy;
    assign busy_next_odd = busy_next;
    assign read_tap = narrow_tap;
    assign read_busy = busy;
    assign read_odd = 1'b0;
  end

  hdp_cfr_cmul #(
      .TERM_W(TERM_W)
  ) u_cmul (
      .clk   (clk),
      .excess(operand),
      .tap   (tap_r),
      .term_i(own_i),
      .term_q(own_q)
  );

endmodule
