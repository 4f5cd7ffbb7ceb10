// Excess of a possible peak for both stages of one CFR, on one reciprocal square root.
module hdp_cfr_excess
  import hdp_pkg::*;
#(
    parameter int unsigned TERM_W = 19,
    parameter int unsigned WIDE_MODE = 0,
    parameter int unsigned LANE = 0  // the stage this lane serves in wide mode
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         wide,
    input  logic        [CFR_STAGES-1:0][2*SAMPLE_W-1:0] power,           // sample at cycle 2
    input  logic        [CFR_STAGES-1:0][  SAMPLE_W-2:0] threshold,
    input  hdp_iq_t     [CFR_STAGES-1:0]                 x_early,         // sample at cycle 6
    input  hdp_iq_t     [CFR_STAGES-1:0]                 x_late,          // sample at cycle 7
    input  hdp_iq_t     [CFR_STAGES-1:0]                 tap0,
    output hdp_iq_t     [CFR_STAGES-1:0]                 excess,          // sample at cycle 9
    output logic signed [CFR_STAGES-1:0][    TERM_W-1:0] tap0_term_i,     // sample at cycle 11
    output logic signed [CFR_STAGES-1:0][    TERM_W-1:0] tap0_term_q,
    input  logic        [2*SAMPLE_W-1:0]                 partner_power,   // wide, stage LANE
    input  logic        [           3:0]                 partner_shift,
    input  logic        [           7:0]                 partner_index,
    input  logic        [          17:0]                 partner_mant,
    input  hdp_iq_t                                      partner_x_late,
    output logic        [CFR_STAGES-1:0][           3:0] own_shift,       // sample at cycle 3
    output logic        [CFR_STAGES-1:0][           7:0] own_index,
    output logic        [CFR_STAGES-1:0][          17:0] own_mant,
    output hdp_iq_t                                      served_excess,   // sample at cycle 9
    output logic signed [    TERM_W-1:0]                 served_term_i,   // sample at cycle 11
    output logic signed [    TERM_W-1:0]                 served_term_q
);

  localparam int unsigned GAIN_FRAC = SAMPLE_FRAC;
  localparam int unsigned EXCESS_W = 2 * SAMPLE_W + 1;
  localparam logic signed [EXCESS_W-1:0] HALF = EXCESS_W'(1) <<< (GAIN_FRAC - 1);
  localparam int unsigned GAIN_AT = 4;  // cycles from the slot to the gain
  localparam int unsigned EXCESS_AT = GAIN_AT + 1;
  localparam int unsigned TERM_AT = EXCESS_AT + 2;
  localparam int unsigned POWER_W = 2 * SAMPLE_W;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned MANT_W = 18;

  typedef struct packed {
    logic stage;
    logic waited;   // served one cycle after its request
    logic partner;  // wide: the sample of the other lane
  } slot_t;

  logic [CFR_STAGES-1:0][SHIFT_W-1:0] fresh_shift;  // sample at cycle 2
  logic [CFR_STAGES-1:0][INDEX_W-1:0] fresh_index;
  logic [CFR_STAGES-1:0][MANT_W-1:0] fresh_mant;
  logic [CFR_STAGES-1:0][SHIFT_W-1:0] held_shift;  // sample at cycle 3
  logic [CFR_STAGES-1:0][INDEX_W-1:0] held_index;
  logic [CFR_STAGES-1:0][MANT_W-1:0] held_mant;
  logic [CFR_STAGES-1:0][POWER_W-1:0] power_1;  // p of the sample at cycle 3
  logic [CFR_STAGES-1:0] rising;  // that p is above the one before
  logic [CFR_STAGES-1:0] request;  // sample at cycle 3 may be a peak
  logic owner;  // stage that owns the next slot
  logic slot_stage;
  logic slot_waited;
  logic pick_partner;  // wide: the partner's sample of the beat is the larger
  logic [SHIFT_W-1:0] slot_shift;
  logic [INDEX_W-1:0] slot_index;
  logic [MANT_W-1:0] slot_mant;
  logic [SAMPLE_W-2:0] slot_threshold;
  slot_t slot_line[0:TERM_AT];
  logic [SAMPLE_W-1:0] gain;
  hdp_iq_t x_r;
  hdp_iq_t tap0_r;
  hdp_iq_t excess_r;
  logic signed [TERM_W-1:0] term_i;
  logic signed [TERM_W-1:0] term_q;
  logic signed [TERM_W-1:0] term_i_r;
  logic signed [TERM_W-1:0] term_q_r;

  if (CFR_STAGES != 2) begin : g_stage_check
    $error("hdp_cfr_excess: slots are laid out for two stages");
  end

  // NORMALIZE AND REQUEST
  // Only a sample above the one before and not below the one after can be a peak, whatever the
  // window, so two requests of one stage are never in adjacent cycles.
  for (genvar s = 0; s < CFR_STAGES; s++) begin : g_front
    hdp_cfr_normalize u_normalize (
        .power(power[s]),
        .shift(fresh_shift[s]),
        .index(fresh_index[s]),
        .mant (fresh_mant[s])
    );

    always_ff @(posedge clk) begin
      held_shift[s] <= fresh_shift[s];
      held_index[s] <= fresh_index[s];
      held_mant[s]  <= fresh_mant[s];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        power_1[s] <= '0;
        rising[s]  <= 1'b0;
      end else begin
        power_1[s] <= power[s];
        rising[s]  <= power[s] > power_1[s];
      end
    end

    assign request[s] = rising[s] && power_1[s] >= power[s];
  end

  assign own_shift = held_shift;
  assign own_index = held_index;
  assign own_mant  = held_mant;

  // SLOTS
  // The stages take the slots in turn. A request that misses its slot is served in the next
  // one from the held values, and the sample after it needs no slot.
  always_ff @(posedge clk) begin
    if (!rst_n) owner <= 1'b0;
    else owner <= !owner;
  end

  // In wide mode the path serves stage LANE of both lanes in every cycle, one sample a beat.
  // Only the larger sample of a beat can be a peak, so that one is served, at the timing of a
  // request served one cycle late.
  if (WIDE_MODE != 0) begin : g_wide_pick
    always_ff @(posedge clk) begin
      if (!rst_n) pick_partner <= 1'b0;
      else if (LANE == 0) pick_partner <= partner_power > power[LANE];
      else pick_partner <= partner_power >= power[LANE];
    end

    assign slot_stage  = wide ? 1'(LANE) : owner;
    assign slot_waited = wide || request[owner];
  end else begin : g_narrow_pick
    logic unused_partner;

    assign unused_partner = ^partner_power;
    assign pick_partner = 1'b0;
    assign slot_stage = owner;
    assign slot_waited = request[owner];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_line <= '{default: '0};
    end else begin
      slot_line[0] <= '{stage: slot_stage, waited: slot_waited, partner: wide && pick_partner};
      for (int k = 1; k <= TERM_AT; k++) slot_line[k] <= slot_line[k-1];
    end
  end

  always_ff @(posedge clk) begin
    slot_threshold <= threshold[slot_stage];
    if (wide && pick_partner) begin
      slot_shift <= partner_shift;
      slot_index <= partner_index;
      slot_mant  <= partner_mant;
    end else if (slot_waited) begin
      slot_shift <= held_shift[slot_stage];
      slot_index <= held_index[slot_stage];
      slot_mant  <= held_mant[slot_stage];
    end else begin
      slot_shift <= fresh_shift[slot_stage];
      slot_index <= fresh_index[slot_stage];
      slot_mant  <= fresh_mant[slot_stage];
    end
  end

  // GAIN
  hdp_cfr_rsqrt u_rsqrt (
      .clk      (clk),
      .shift    (slot_shift),
      .index    (slot_index),
      .mant     (slot_mant),
      .threshold(slot_threshold),
      .gain     (gain)
  );

  // EXCESS
  // The sample and the tap are picked a cycle ahead so that no select sits in front of a
  // multiplier.
  always_ff @(posedge clk) begin
    if (slot_line[GAIN_AT-1].partner) x_r <= partner_x_late;
    else if (slot_line[GAIN_AT-1].waited) x_r <= x_late[slot_line[GAIN_AT-1].stage];
    else x_r <= x_early[slot_line[GAIN_AT-1].stage];
    tap0_r <= tap0[slot_line[GAIN_AT].stage];
  end

  always_ff @(posedge clk) begin
    excess_r.i <= SAMPLE_W'((EXCESS_W'(x_r.i) * $signed({1'b0, gain}) + HALF) >>> GAIN_FRAC);
    excess_r.q <= SAMPLE_W'((EXCESS_W'(x_r.q) * $signed({1'b0, gain}) + HALF) >>> GAIN_FRAC);
  end

  // TAP 0 TERM
  hdp_cfr_cmul #(
      .TERM_W(TERM_W)
  ) u_tap0 (
      .clk   (clk),
      .excess(excess_r),
      .tap   (tap0_r),
      .term_i(term_i),
      .term_q(term_q)
  );

  always_ff @(posedge clk) begin
    term_i_r <= term_i;
    term_q_r <= term_q;
  end

  assign served_excess = excess_r;
  assign served_term_i = term_i_r;
  assign served_term_q = term_q_r;

  // ALIGNMENT
  // A request served in its own cycle is held for one cycle, so that every stage sees its
  // results at the same cycle of the sample whichever slot served it.
  for (genvar s = 0; s < CFR_STAGES; s++) begin : g_stage
    logic excess_mine;
    logic excess_direct;
    logic term_mine;
    logic term_direct;
    hdp_iq_t excess_hold;
    logic signed [TERM_W-1:0] term_i_hold;
    logic signed [TERM_W-1:0] term_q_hold;

    assign excess_mine = slot_line[EXCESS_AT].stage == 1'(s);
    assign excess_direct = excess_mine && slot_line[EXCESS_AT].waited;
    assign term_mine = slot_line[TERM_AT].stage == 1'(s);
    assign term_direct = term_mine && slot_line[TERM_AT].waited;

    always_ff @(posedge clk) begin
      if (excess_mine && !slot_line[EXCESS_AT].waited) excess_hold <= excess_r;
      if (term_mine && !slot_line[TERM_AT].waited) begin
        term_i_hold <= term_i_r;
        term_q_hold <= term_q_r;
      end
    end

    assign excess[s] = excess_direct ? excess_r : excess_hold;
    assign tap0_term_i[s] = term_direct ? term_i_r : term_i_hold;
    assign tap0_term_q[s] = term_direct ? term_q_r : term_q_hold;
  end

endmodule
