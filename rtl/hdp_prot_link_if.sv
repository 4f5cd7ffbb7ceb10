// Squares, clip flags and the odd-sample gain level passed between the two protection lanes.
interface hdp_prot_link_if;
  import hdp_pkg::*;

  logic [2*SAMPLE_W-1:0] square_out[2];  // I^2 and Q^2 of the output sample
  logic [2*SAMPLE_W-1:0] square_in[2];  // I^2 and Q^2 of the channel input sample
  logic clipped;  // registered clip flag of a valid sample
  logic [4:0] odd_level;  // gain level of the odd sample, from the even lane

  modport src(output square_out, output square_in, output clipped, output odd_level);
  modport dst(input square_out, input square_in, input clipped, input odd_level);
endinterface
