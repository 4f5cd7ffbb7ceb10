// Signals that one CFR lane of a wide pair hands to its partner.
interface hdp_cfr_link_if;
  import hdp_pkg::*;

  localparam int unsigned LINK_DEPTH = CFR_WIN_MAX / 2 + 1;  // envelopes of the newest beats
  localparam int unsigned LINK_TERM_W = SAMPLE_W + 3;

  // DETECTION, per stage
  logic [CFR_STAGES-1:0][LINK_DEPTH-1:0][2*SAMPLE_W-1:0] power;  // newest first, cycle 2
  logic [CFR_STAGES-1:0][CFR_WIN_MAX:1] not_below;  // older sample k not below the newest, cycle 3
  logic [CFR_STAGES-1:0] peak;  // cycle 10
  logic [CFR_STAGES-1:0] peak_aligned;  // cycle 11
  logic [CFR_STAGES-1:0] skipped;

  // EXCESS OPERANDS, per stage
  logic [CFR_STAGES-1:0][3:0] shift;  // cycle 3
  logic [CFR_STAGES-1:0][7:0] index;
  logic [CFR_STAGES-1:0][17:0] mant;
  hdp_iq_t [CFR_STAGES-1:0] x_late;  // cycle 7

  // EXCESS RESULTS of the stage this lane serves
  hdp_iq_t excess;  // cycle 9
  logic signed [LINK_TERM_W-1:0] tap0_term_i;  // cycle 11
  logic signed [LINK_TERM_W-1:0] tap0_term_q;

  modport src(
      output power,
      output not_below,
      output peak,
      output peak_aligned,
      output skipped,
      output shift,
      output index,
      output mant,
      output x_late,
      output excess,
      output tap0_term_i,
      output tap0_term_q
  );
  modport dst(
      input power,
      input not_below,
      input peak,
      input peak_aligned,
      input skipped,
      input shift,
      input index,
      input mant,
      input x_late,
      input excess,
      input tap0_term_i,
      input tap0_term_q
  );
endinterface
