// One cancellation-pulse generator of a CFR stage.
module hdp_cfr_pulse_gen
  import hdp_pkg::*;
#(
    parameter int unsigned TERM_W = 19
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,        // take the peak decided this cycle
    input  hdp_iq_t                     excess,       // excess of that peak
    input  hdp_iq_t                     next_excess,  // excess of the following cycle
    input  logic signed [   TERM_W-1:0] tap0_term_i,  // its tap 0 term, computed ahead
    input  logic signed [   TERM_W-1:0] tap0_term_q,
    input  hdp_iq_t                     tap1,
    input  hdp_iq_t                     tap2,
    output logic        [CFR_TAP_W-1:0] read_tap,
    input  hdp_iq_t                     read_data,
    output logic                        busy,
    output logic                        busy_next,    // busy in the next cycle
    output logic signed [   TERM_W-1:0] term_i,       // term for the output sum
    output logic signed [   TERM_W-1:0] term_q
);

  localparam int unsigned COUNT_W = CFR_TAP_W;
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(CFR_TAPS - 1);
  localparam logic [CFR_TAP_W-1:0] FIRST_READ = CFR_TAP_W'(3);

  logic [COUNT_W-1:0] count;  // cycles left, zero when free
  hdp_iq_t operand;
  hdp_iq_t tap_r;
  logic signed [TERM_W-1:0] own_i;
  logic signed [TERM_W-1:0] own_q;

  assign busy = count != '0;
  assign busy_next = start || count > COUNT_W'(1);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      read_tap <= FIRST_READ;
    end else if (start) begin
      count <= LAST_COUNT;
      read_tap <= FIRST_READ;
    end else if (busy) begin
      count <= count - 1'b1;
      read_tap <= read_tap + 1'b1;
    end
  end

  // TAP AND EXCESS REGISTERS
  // A free generator keeps tap 1 loaded and multiplies the candidate excess, so
  // that its first own product falls in the cycle of the decision. The operand is
  // loaded one cycle ahead (next_excess while free, held while busy) to keep the
  // busy decode and its fan-out out of the multiply cycle.
  always_ff @(posedge clk) begin
    if (start) operand <= excess;
    else if (count > COUNT_W'(1)) operand <= operand;
    else operand <= next_excess;
  end

  always_ff @(posedge clk) begin
    if (start) tap_r <= tap2;
    else if (count > COUNT_W'(2)) tap_r <= read_data;
    else tap_r <= tap1;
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

  // TERM
  always_ff @(posedge clk) begin
    if (start) begin
      term_i <= tap0_term_i;
      term_q <= tap0_term_q;
    end else if (busy) begin
      term_i <= own_i;
      term_q <= own_q;
    end else begin
      term_i <= '0;
      term_q <= '0;
    end
  end

endmodule
