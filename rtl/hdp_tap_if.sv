// Reference tap of every channel (the actuator input) towards the capture unit.
interface hdp_tap_if #(
    parameter int unsigned NUM_CHANNELS = 4
);
  import hdp_pkg::*;

  hdp_iq_t [NUM_CHANNELS-1:0] data;
  hdp_side_t [NUM_CHANNELS-1:0] side;

  modport src(output data, output side);
  modport dst(input data, input side);
endinterface
