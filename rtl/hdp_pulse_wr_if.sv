// CFR cancellation pulse writes through the registers' indirect port.
interface hdp_pulse_wr_if;
  import hdp_pkg::*;

  logic valid;
  logic [CHANNEL_W-1:0] channel;
  logic stage;
  logic [CFR_TAP_W-1:0] tap;
  hdp_iq_t data;

  modport src(output valid, output channel, output stage, output tap, output data);
  modport dst(input valid, input channel, input stage, input tap, input data);
endinterface
