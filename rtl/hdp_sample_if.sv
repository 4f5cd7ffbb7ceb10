// One channel's sample stream with its sideband, one sample per clock.
interface hdp_sample_if;
  import hdp_pkg::*;

  hdp_iq_t data;
  hdp_side_t side;

  modport src(output data, output side);
  modport dst(input data, input side);
endinterface
