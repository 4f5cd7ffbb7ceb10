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

  modport regs(output glob, output chan, input meter_in, input meter_out, input sat_count,
               input cfr_skipped);
  modport unit(input glob, input chan);
  modport cfr(input glob, input chan, output cfr_skipped);
  modport prot(input glob, input chan, output meter_in, output meter_out, output sat_count);
endinterface
