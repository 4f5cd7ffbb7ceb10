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
  localparam int unsigned FOLD_STEPS = 4;  // taken in closed form in the first register
  localparam int unsigned CORDIC_STAGES = 6;
  localparam int unsigned SINGLE_STAGES = 2 * CORDIC_STAGES - (ITERATIONS - FOLD_STEPS);
  localparam int unsigned GUARD = 8;  // fraction bits inside the CORDIC
  localparam int unsigned FOLD_SHIFT = 2;  // x and y after the fold are multiples of 4
  localparam int unsigned ENV_FRAC = 6;  // fraction bits kept for the scaling
  localparam int unsigned X_W = 25;  // x stays positive and below 2^25
  localparam int unsigned Y_W = 22;  // widest y after the fold
  localparam int unsigned FOLD_X_W = X_W - FOLD_SHIFT;
  localparam int unsigned FOLD_Y_W = Y_W - FOLD_SHIFT;
  localparam int unsigned COMPARE_W = SAMPLE_W + 6;
  localparam int unsigned TURN_COPIES = 4;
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

  // Signed width of the largest |y| after a number of iterations, from a run over every input. Each
  // step computes y in this width only, which shortens its carry chain and changes no result.
  function automatic int unsigned y_width(input int unsigned iterations);
    if (iterations <= 5) return Y_W;
    return 27 - iterations;
  endfunction

  // The early stages, where y is wide, take one step and the last two stages take two.
  function automatic int unsigned first_step(input int unsigned stage);
    if (stage < SINGLE_STAGES) return FOLD_STEPS + stage;
    return FOLD_STEPS + SINGLE_STAGES + 2 * (stage - SINGLE_STAGES);
  endfunction

  typedef logic [X_W-1:0] x_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic [TURN_COPIES-1:0] turn_t;

  // FOLD AND FIRST FOUR STEPS
  // The guard bits absorb every bit that the first four steps shift out, so x and y after them are
  // sums of |I| and |Q| with fixed coefficients, one pair for each of the eight ways the three sign
  // tests can go. All eight pairs and the tests are summed from the inputs at once, with |v| entering
  // each sum as v XOR s plus s.
  typedef logic signed [COMPARE_W-1:0] compare_t;

  typedef logic signed [FOLD_X_W:0] weighed_t;

  typedef struct packed {
    logic sign_i;
    logic sign_q;
    logic [SAMPLE_W-1:0] flip_i;
    logic [SAMPLE_W-1:0] flip_q;
  } folded_t;

  folded_t folded;

  assign folded.sign_i = in.data.i[SAMPLE_W-1];
  assign folded.sign_q = in.data.q[SAMPLE_W-1];
  assign folded.flip_i = in.data.i ^ {SAMPLE_W{folded.sign_i}};
  assign folded.flip_q = in.data.q ^ {SAMPLE_W{folded.sign_q}};

  // q_weight * |Q| >= i_weight * |I|
  function automatic logic at_least(input folded_t value, input compare_t q_weight,
                                    input compare_t i_weight);
    compare_t difference;
    difference = q_weight * compare_t'(value.flip_q) - i_weight * compare_t'(value.flip_i) +
        q_weight * compare_t'(value.sign_q) - i_weight * compare_t'(value.sign_i);
    return !difference[COMPARE_W-1];
  endfunction

  // i_weight * |I| + q_weight * |Q|
  function automatic weighed_t weigh(input folded_t value, input weighed_t i_weight,
                                     input weighed_t q_weight);
    return i_weight * weighed_t'(value.flip_i) + q_weight * weighed_t'(value.flip_q) +
        i_weight * weighed_t'(value.sign_i) + q_weight * weighed_t'(value.sign_q);
  endfunction

  localparam int unsigned FOLD_WAYS = 8;

  // Coefficients of |I| and |Q| in x and y after four steps, by {|Q|>=|I|, second test, third test}.
  localparam weighed_t X_I_WEIGHT[FOLD_WAYS] = '{105, 103, 95, 81, 67, 45, 21, -5};
  localparam weighed_t X_Q_WEIGHT[FOLD_WAYS] = '{-5, 21, 45, 67, 81, 95, 103, 105};
  localparam weighed_t Y_I_WEIGHT[FOLD_WAYS] = '{5, -21, -45, -67, -81, -95, -103, -105};
  localparam weighed_t Y_Q_WEIGHT[FOLD_WAYS] = '{105, 103, 95, 81, 67, 45, 21, -5};

  logic q_above_i;
  logic second_test;
  logic third_test;
  logic [2:0] way;

  assign q_above_i   = at_least(folded, 1, 1);
  assign second_test = q_above_i ? at_least(folded, 1, 3) : at_least(folded, 3, 1);

  always_comb begin
    case ({
      q_above_i, second_test
    })
      2'b11:   third_test = at_least(folded, 1, 13);
      2'b10:   third_test = at_least(folded, 7, 11);
      2'b01:   third_test = at_least(folded, 11, 7);
      default: third_test = at_least(folded, 13, 1);
    endcase
  end

  assign way = {q_above_i, second_test, third_test};

  // Kept as separate sums, because synthesis otherwise picks the coefficients first and puts the
  // wide select in front of the carry chain.
  (* keep *) logic [FOLD_X_W-1:0] x_way[FOLD_WAYS];
  (* keep *) logic signed [FOLD_Y_W-1:0] y_way[FOLD_WAYS];

  for (genvar index = 0; index < FOLD_WAYS; index++) begin : g_way
    assign x_way[index] = FOLD_X_W'(weigh(folded, X_I_WEIGHT[index], X_Q_WEIGHT[index]));
    assign y_way[index] = FOLD_Y_W'(weigh(folded, Y_I_WEIGHT[index], Y_Q_WEIGHT[index]));
  end

  x_t x_q[CORDIC_STAGES+1];
  y_t y_q[CORDIC_STAGES+1];
  turn_t turn_q[CORDIC_STAGES];  // copies of the sign of y_q
  hdp_iq_t data_q[LAT_MAG];
  hdp_side_t side_q[LAT_MAG];

  always_ff @(posedge clk) begin
    x_q[0] <= {x_way[way], FOLD_SHIFT'(0)};
    y_q[0] <= {y_way[way], FOLD_SHIFT'(0)};
  end

  // Kept apart so that synthesis does not join the copies back into one register.
  (* keep *)
  always_ff @(posedge clk) begin
    turn_q[0] <= {TURN_COPIES{y_way[way][FOLD_Y_W-1]}};
  end

  // CORDIC ITERATIONS
  // A step with y >= 0 adds y >> k to x and subtracts x >> k from y, and the other way round for a
  // negative y. In both cases x grows by |y >> k| rounded away from zero, a short positive word.
  // A set turn bit means y is negative. Each copy of the turn bit drives half of a word.
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_cordic
    localparam int unsigned STEP = first_step(stage);
    localparam int unsigned Y_IN_W = y_width(STEP);
    localparam int unsigned Y_MID_W = y_width(STEP + 1);
    localparam int unsigned LOW_W = Y_IN_W - STEP;  // width of the x increment
    localparam int unsigned HIGH_W = X_W - LOW_W;

    logic [LOW_W-1:0] increment;
    logic y_subtract;  // the carry-in of y - (x >> k)
    logic signed [Y_MID_W-1:0] y_mid;
    x_t x_next;
    y_t y_next;

    assign y_subtract = ~turn_q[stage][3];
    assign increment = y_q[stage][Y_IN_W-1:STEP] ^
        {{(LOW_W - LOW_W / 2) {turn_q[stage][0]}}, {(LOW_W / 2) {turn_q[stage][1]}}};
    assign y_mid = Y_MID_W'(y_q[stage]) + (Y_MID_W'(x_q[stage] >> STEP) ^
        {{(Y_MID_W - Y_MID_W / 2) {~turn_q[stage][2]}}, {(Y_MID_W / 2) {y_subtract}}}) +
        Y_MID_W'(y_subtract);

    if (stage < SINGLE_STAGES) begin : g_single
      assign x_next = x_q[stage] + x_t'(increment) + x_t'(turn_q[stage][1]);
      assign y_next = y_t'(y_mid);
    end else begin : g_double
      // Second step. Its sign arrives late, so both directions of y are summed and the sign picks
      // one at the end. x takes both increments in one sum of the low bits, and the carry out of
      // it, 0 to 2, picks one of three upper halves summed beforehand. The kept wires stop
      // synthesis from folding these back into single adders behind the late sign and carry.
      localparam int unsigned Y_OUT_W = y_width(STEP + 2);
      localparam int unsigned LOW_MID_W = Y_MID_W - STEP - 1;

      logic turn_mid;
      logic [LOW_W:0] low_mid;
      logic [LOW_MID_W-1:0] increment_mid;
      logic [LOW_W+1:0] low_next;
      x_t x_mid;
      (* keep *) logic [HIGH_W-1:0] high_plus_one;
      (* keep *) logic [HIGH_W-1:0] high_plus_two;
      (* keep *) logic signed [Y_OUT_W-1:0] y_up;
      (* keep *) logic signed [Y_OUT_W-1:0] y_down;

      assign turn_mid = y_mid[Y_MID_W-1];
      assign high_plus_one = x_q[stage][X_W-1:LOW_W] + 1'b1;
      assign high_plus_two = x_q[stage][X_W-1:LOW_W] + HIGH_W'(2);

      assign low_mid = (LOW_W + 1)'(x_q[stage][LOW_W-1:0]) + (LOW_W + 1)'(increment) +
          (LOW_W + 1)'(turn_q[stage][1]);
      assign x_mid = {low_mid[LOW_W] ? high_plus_one : x_q[stage][X_W-1:LOW_W], low_mid[LOW_W-1:0]};

      assign y_up = Y_OUT_W'(y_mid) + Y_OUT_W'(x_mid >> (STEP + 1));
      assign y_down = Y_OUT_W'(y_mid) - Y_OUT_W'(x_mid >> (STEP + 1));
      assign y_next = turn_mid ? y_t'(y_up) : y_t'(y_down);

      assign increment_mid = y_mid[Y_MID_W-1:STEP+1] ^ {LOW_MID_W{turn_mid}};
      assign low_next = (LOW_W + 2)'(x_q[stage][LOW_W-1:0]) + (LOW_W + 2)'(increment) +
          (LOW_W + 2)'(turn_q[stage][1]) + (LOW_W + 2)'(increment_mid) + (LOW_W + 2)'(turn_mid);

      always_comb begin
        case (low_next[LOW_W+1:LOW_W])
          2'd0: x_next = {x_q[stage][X_W-1:LOW_W], low_next[LOW_W-1:0]};
          2'd1: x_next = {high_plus_one, low_next[LOW_W-1:0]};
          default: x_next = {high_plus_two, low_next[LOW_W-1:0]};
        endcase
      end
    end

    always_ff @(posedge clk) begin
      x_q[stage+1] <= x_next;
      y_q[stage+1] <= y_next;
    end

    if (stage + 1 < CORDIC_STAGES) begin : g_turn
      (* keep *)
      always_ff @(posedge clk) begin
        turn_q[stage+1] <= {TURN_COPIES{y_next[Y_W-1]}};
      end
    end
  end

  // SCALE TO NODE POSITION
  logic [ENV_W-1:0] envelope;
  logic [ENV_W+SCALE_SPLIT-1:0] product_lo_q;
  logic [PRODUCT_W-SCALE_SPLIT-1:0] product_hi_q;
  logic clamp_q;
  logic [PRODUCT_W-1:0] product;
  logic [POSITION_W-1:0] position;

  assign envelope = ENV_W'(x_q[CORDIC_STAGES] >> (GUARD - ENV_FRAC));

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
