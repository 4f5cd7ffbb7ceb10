// Configuration from hdp_regs to the units, and counters and meters back.
interface hdp_cfg_if #(
    parameter int unsigned NUM_CHANNELS = 4
);
  import hdp_pkg::*;

  hdp_glob_cfg_t glob;
  hdp_chan_cfg_t [NUM_CHANNELS-1:0] chan;

  logic [NUM_CHANNELS-1:0][31:0] meter_in;
  logic [NUM_CHANNELS-1:0][31:0] meter_out;
  logic [NUM_CHANNELS-1:0][31:0] sat_count;
  logic [NUM_CHANNELS-1:0][31:0] cfr_skipped;

  // Wide mode, both bits of a pair equal. flush is high for one cycle after an accepted mode change
  // and returns both lanes' sample path to the state that reset leaves.
  logic [NUM_CHANNELS-1:0] wide;
  logic [NUM_CHANNELS-1:0] flush;

  modport regs(output glob, output chan, input meter_in, input meter_out, input sat_count,
               input cfr_skipped, output wide, output flush);
  modport unit(input glob, input chan, input wide, input flush);
  modport cfr(input glob, input chan, output cfr_skipped, input wide, input flush);
  modport prot(input glob, input chan, output meter_in, output meter_out, output sat_count,
               input wide, input flush);
endinterface
