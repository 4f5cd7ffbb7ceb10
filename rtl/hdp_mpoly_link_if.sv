// Delay-line taps and bank state that one lane of a wide pair shows its partner's polynomial stage.
interface hdp_mpoly_link_if #(
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS  = 0
);
  import hdp_pkg::*;

  localparam int unsigned DATA_DEPTH = MEMORY_DEPTH + 3;
  localparam int unsigned INDEX_DEPTH = CROSS_TERMS > 0 ?
      MEMORY_DEPTH + XTERM_LEAD + XTERM_LAG_MAX : MEMORY_DEPTH;

  hdp_iq_t data[DATA_DEPTH];  // data line, head first
  logic [NODE_W-1:0] index[INDEX_DEPTH];  // envelope line, head first
  logic [FRAC_W:0] frac[INDEX_DEPTH];
  logic select;  // registered bank select
  logic tag;  // swap_poly of the sample at the line head

  // bank state that only the checkers compare
  logic [1:0] identity;
  hdp_pairing_t pairing[2];

  modport src(
      output data,
      output index,
      output frac,
      output select,
      output tag,
      output identity,
      output pairing
  );
  modport dst(
      input data,
      input index,
      input frac,
      input select,
      input tag,
      input identity,
      input pairing
  );
endinterface
