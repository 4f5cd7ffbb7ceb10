// Envelope of a sample as table index and fraction, by a pipelined vectoring CORDIC.
module hdp_mag
  import hdp_pkg::*;
#(
    parameter int unsigned NODES = 32
) (
    input logic clk,
    input logic rst_n,
    hdp_sample_if.dst in,
    hdp_env_if.src out
);

  // CONSTANTS
  localparam int unsigned ITERATIONS = 12;
  localparam int unsigned CORDIC_STAGES = ITERATIONS / 2;
  localparam int unsigned GUARD = 8;  // fraction bits inside the CORDIC
  localparam int unsigned ENV_FRAC = 6;  // fraction bits kept for the scaling
  localparam int unsigned CORDIC_W = 26;
  localparam int unsigned ENV_W = 23;
  localparam int unsigned SCALE_W = 22;
  localparam int unsigned SCALE_SPLIT = 11;
  localparam int unsigned PRODUCT_W = ENV_W + SCALE_W;
  localparam int unsigned POSITION_W = NODE_W + FRAC_W + 1;
  localparam longint unsigned GAIN_Q30 = 64'd1768195293;  // CORDIC gain of 12 iterations, x 2^30

  // Smallest shift that gives a SCALE_W-bit constant, and the rounded constant.
  function automatic int unsigned scale_shift(input int unsigned nodes);
    longint unsigned scale;
    for (int unsigned shift = 16; shift < 40; shift++) begin
      scale = (((longint'(nodes) - 1) << (shift + 22)) + GAIN_Q30) / (2 * GAIN_Q30);
      if (scale >= (64'd1 << (SCALE_W - 1))) return shift;
    end
    return 0;
  endfunction

  localparam int unsigned SHIFT = scale_shift(NODES);
  localparam longint unsigned SCALE =
      (((longint'(NODES) - 1) << (SHIFT + 22)) + GAIN_Q30) / (2 * GAIN_Q30);
  localparam longint unsigned LAST_POSITION = (longint'(NODES) - 1) << FRAC_W;
  localparam longint unsigned ENV_CLAMP =
      ((LAST_POSITION << SHIFT) - (64'd1 << (SHIFT - 1)) + SCALE - 1) / SCALE;
  localparam logic [SCALE_SPLIT-1:0] SCALE_LO = SCALE_SPLIT'(SCALE);
  localparam logic [SCALE_W-SCALE_SPLIT-1:0] SCALE_HI = (SCALE_W - SCALE_SPLIT)'(SCALE >> SCALE_SPLIT);
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(64'd1 << (SHIFT - 1));

  localparam int unsigned LAT_FOLD = 1;
  localparam int unsigned LAT_SCALE = 2;

  if (LAT_FOLD + CORDIC_STAGES + LAT_SCALE != LAT_MAG) begin : g_latency_check
    $error("hdp_mag pipeline does not match LAT_MAG");
  end
  if (NODES < 2 || NODES > LUT_NODES_MAX) begin : g_nodes_check
    $error("hdp_mag NODES out of range");
  end

  typedef logic signed [CORDIC_W-1:0] cordic_t;

  // One vectoring step, rotating towards the x axis.
  function automatic void rotate(input cordic_t x_in, input cordic_t y_in, input int unsigned step,
                                 output cordic_t x_out, output cordic_t y_out);
    if (!y_in[CORDIC_W-1]) begin
      x_out = x_in + (y_in >>> step);
      y_out = y_in - (x_in >>> step);
    end else begin
      x_out = x_in - (y_in >>> step);
      y_out = y_in + (x_in >>> step);
    end
  endfunction

  // Widen before negating so that -(-32768) becomes +32768.
  function automatic cordic_t magnitude(input logic signed [SAMPLE_W-1:0] value);
    cordic_t wide;
    wide = cordic_t'(value);
    return (value < 0 ? -wide : wide) <<< GUARD;
  endfunction

  // FOLD TO THE FIRST QUADRANT
  cordic_t x_q[CORDIC_STAGES+1];
  cordic_t y_q[CORDIC_STAGES+1];
  hdp_iq_t data_q[LAT_MAG];
  hdp_side_t side_q[LAT_MAG];

  always_ff @(posedge clk) begin
    x_q[0] <= magnitude(in.data.i);
    y_q[0] <= magnitude(in.data.q);
  end

  // CORDIC ITERATIONS
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_cordic
    cordic_t x_mid;
    cordic_t y_mid;
    cordic_t x_next;
    cordic_t y_next;

    always_comb begin
      rotate(x_q[stage], y_q[stage], 2 * stage, x_mid, y_mid);
      rotate(x_mid, y_mid, 2 * stage + 1, x_next, y_next);
    end

    always_ff @(posedge clk) begin
      x_q[stage+1] <= x_next;
      y_q[stage+1] <= y_next;
    end
  end

  // SCALE TO NODE POSITION
  logic [ENV_W-1:0] envelope;
  logic [ENV_W+SCALE_SPLIT-1:0] product_lo_q;
  logic [PRODUCT_W-SCALE_SPLIT-1:0] product_hi_q;
  logic clamp_q;
  logic [PRODUCT_W-1:0] product;
  logic [POSITION_W-1:0] position;

  assign envelope = ENV_W'(x_q[CORDIC_STAGES] >>> (GUARD - ENV_FRAC));

  always_ff @(posedge clk) begin
    product_lo_q <= envelope * SCALE_LO;
    product_hi_q <= envelope * SCALE_HI;
    clamp_q <= 64'(envelope) >= ENV_CLAMP;
  end

  assign product = (PRODUCT_W'(product_hi_q) << SCALE_SPLIT) + PRODUCT_W'(product_lo_q) + ROUND_HALF;
  assign position = POSITION_W'(product >> SHIFT);

  always_ff @(posedge clk) begin
    if (clamp_q) begin
      out.index <= NODE_W'(NODES - 2);
      out.frac  <= (FRAC_W + 1)'(1 << FRAC_W);
    end else begin
      out.index <= NODE_W'(position >> FRAC_W);
      out.frac  <= {1'b0, position[FRAC_W-1:0]};
    end
  end

  // SAMPLE AND SIDEBAND ALONGSIDE
  always_ff @(posedge clk) begin
    data_q[0] <= in.data;
    for (int unsigned stage = 1; stage < LAT_MAG; stage++) data_q[stage] <= data_q[stage-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < LAT_MAG; stage++) side_q[stage] <= '0;
    end else begin
      side_q[0] <= in.side;
      for (int unsigned stage = 1; stage < LAT_MAG; stage++) side_q[stage] <= side_q[stage-1];
    end
  end

  assign out.data = data_q[LAT_MAG-1];
  assign out.side = side_q[LAT_MAG-1];

endmodule
