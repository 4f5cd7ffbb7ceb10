// Commit arming, bank state and swap notification between the sequencer and the sample path.
interface hdp_bank_if #(
    parameter int unsigned NUM_CHANNELS = 4
);
  import hdp_pkg::*;

  // commit arming towards the ingress of each channel
  logic [NUM_CHANNELS-1:0] arm;  // pulse, loads at and sample
  hdp_commit_at_e [NUM_CHANNELS-1:0] arm_at;
  logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0] arm_sample;
  logic [NUM_CHANNELS-1:0] arm_lut;  // stages to swap
  logic [NUM_CHANNELS-1:0] arm_poly;
  logic [NUM_CHANNELS-1:0] disarm;  // pulse, drops an arm whose tag is not yet issued

  // from the ingress
  logic [NUM_CHANNELS-1:0] armed;  // waiting for the tagged sample
  logic [NUM_CHANNELS-1:0] tag_issued;  // pulse, the tag entered the pipeline
  logic [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0] sample_index;  // valid samples accepted so far

  // identity restore on CLEAR
  logic [NUM_CHANNELS-1:0] clear;  // pulse, both banks of both stages to identity

  // from the stages
  logic [NUM_CHANNELS-1:0] lut_swapped;  // pulse when the tag reaches the stage
  logic [NUM_CHANNELS-1:0] poly_swapped;
  logic [NUM_CHANNELS-1:0] lut_active;  // active bank select
  logic [NUM_CHANNELS-1:0] poly_active;

  modport seq(output arm, output arm_at, output arm_sample, output arm_lut, output arm_poly,
              output disarm, output clear, input armed, input tag_issued, input sample_index,
              input lut_swapped, input poly_swapped, input lut_active, input poly_active);
  modport ingress(input arm, input arm_at, input arm_sample, input arm_lut, input arm_poly,
                  input disarm, output armed, output tag_issued, output sample_index);
  modport lut(input clear, output lut_swapped, output lut_active);
  modport poly(input clear, output poly_swapped, output poly_active);
  modport mon(input arm, input arm_at, input arm_sample, input arm_lut, input arm_poly,
              input disarm, input clear, input armed, input tag_issued, input sample_index,
              input lut_swapped, input poly_swapped, input lut_active, input poly_active);
endinterface
