// Shadow-bank and replica table writes from the solver.
interface hdp_tbl_wr_if;
  import hdp_pkg::*;

  logic valid;
  logic replica;  // write the replica actuator, not a channel
  logic [CHANNEL_W-1:0] channel;
  hdp_stage_e stage;
  logic cross_term;  // polynomial stage: tap is a cross term, not a memory tap
  logic [1:0] tap;  // polynomial memory tap or cross term, 0 for the gain table
  logic [NODE_W-1:0] node;
  hdp_coef_t data;

  // pairing of the polynomial shadow bank (or of the replica), written with its tables
  logic pairing_wr;
  hdp_pairing_t pairing;

  modport src(output valid, output replica, output channel, output stage, output cross_term,
              output tap, output node, output data, output pairing_wr, output pairing);
  modport dst(input valid, input replica, input channel, input stage, input cross_term, input tap,
              input node, input data, input pairing_wr, input pairing);
endinterface
