// Envelope as table index and fraction, with the sample it belongs to.
interface hdp_env_if;
  import hdp_pkg::*;

  logic [NODE_W-1:0] index;  // left node, 0 to nodes-2
  logic [FRAC_W:0] frac;  // 0 to 2^FRAC_W inclusive
  hdp_iq_t data;
  hdp_side_t side;

  modport src(output index, output frac, output data, output side);
  modport dst(input index, input frac, input data, input side);
endinterface
