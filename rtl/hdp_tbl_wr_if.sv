// Shadow-bank and replica table writes from the solver.
interface hdp_tbl_wr_if;
  import hdp_pkg::*;

  logic valid;
  logic replica;  // write the replica actuator, not a channel
  logic [CHANNEL_W-1:0] channel;
  hdp_stage_e stage;
  logic [1:0] tap;  // polynomial tap, 0 for the gain table
  logic [NODE_W-1:0] node;
  hdp_coef_t data;

  modport src(output valid, output replica, output channel, output stage, output tap, output node,
              output data);
  modport dst(input valid, input replica, input channel, input stage, input tap, input node,
              input data);
endinterface
