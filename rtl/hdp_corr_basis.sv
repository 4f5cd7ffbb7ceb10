// Orthogonal memory-polynomial basis built on the replayed stream.
module hdp_corr_basis
  import hdp_pkg::*;
#(
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned VALUE_W = 18,
    parameter int unsigned FLAGS_W = 5,
    parameter int unsigned DROP_DELAY = 6,  // in_drop of a sample trails its in_flags
    parameter int unsigned SLOT_FLAG = 4  // flag bit naming the pass slot of a sample
) (
    input logic clk,
    input logic rst_n,

    input logic                 in_basis_on_x,
    input logic [2*VALUE_W-1:0] in_x,           // {q, i}
    input logic [2*VALUE_W-1:0] in_r,
    input logic [2*VALUE_W-1:0] in_y,
    input logic [  FLAGS_W-1:0] in_flags,
    input logic                 in_drop,
    /* verilator lint_off UNUSEDSIGNAL */  // read only in a build with cross terms
    input hdp_pairing_t [1:0]   slot_terms,     // enabled terms of each pass slot, packed from 0
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [POLY_ORDER*MEMORY_DEPTH+(POLY_ORDER-1)*CROSS_TERMS-1:0][2*VALUE_W-1:0] psi,
    output logic [              2*VALUE_W-1:0]                out_x,
    output logic [              2*VALUE_W-1:0]                out_r,
    output logic [              2*VALUE_W-1:0]                out_y,
    output logic [                FLAGS_W-1:0]                out_flags,
    output logic                                              out_drop
);

  localparam int unsigned K = POLY_ORDER;
  localparam int unsigned M = MEMORY_DEPTH;
  localparam int unsigned HORNER_STEPS = K - 1;
  localparam int unsigned H_W = 32;  // Q16 polynomial value
  localparam int unsigned H_FRAC = 16;
  localparam int unsigned R_W = 17;  // Q15 envelope, 0 to 2^15
  localparam int unsigned POS_W = NODE_W + FRAC_W + 1;
  localparam longint RECIP_63 = 266305;  // 2^21 * 8 / 63, rounded
  localparam int unsigned RECIP_SHIFT = 21;

  // Front pipeline: select, envelope, r15; then two stages per Horner step and two for psi.
  localparam int unsigned LAT_FRONT = 1 + LAT_MAG + 1;
  localparam int unsigned LAT_HORNER = 2 * HORNER_STEPS;
  localparam int unsigned LAT_PSI = 2;
  localparam int unsigned LAT_SIDE = LAT_FRONT + LAT_HORNER + LAT_PSI;

  // With cross terms the basis of sample n is formed when n + 1 has been enveloped, so the samples
  // and flags that leave with it wait one cycle more. Samples of a pass arrive back to back.
  localparam int unsigned LEAD = CROSS_TERMS > 0 ? XTERM_LEAD : 0;
  localparam int unsigned LAT_OUT = LAT_SIDE + LEAD;
  localparam int unsigned LAT_DROP = LAT_OUT - DROP_DELAY;
  localparam int unsigned S_DEPTH = M + LEAD;  // s(t - a), a = 0 .. M with the lead
  localparam int unsigned Q_DEPTH = M - 1 + XTERM_LAG_MAX + LEAD;  // q(t - b), b = 0 .. M + 3

  typedef logic signed [H_W-1:0] poly_t;
  typedef struct packed {
    logic signed [VALUE_W-1:0] q;
    logic signed [VALUE_W-1:0] i;
  } cvalue_t;

  // Coefficient c(k, l) of q_k, zero above the degree so that every order runs the same steps.
  function automatic longint factorial(input int unsigned n);
    longint result = 1;
    for (int unsigned i = 2; i <= n; i++) result = result * longint'(i);
    return result;
  endfunction

  function automatic longint coef(input int unsigned k, input int unsigned l);
    longint magnitude;
    if (l > k) return 0;
    magnitude = factorial(k + l) / (factorial(l - 1) * factorial(l + 1) * factorial(k - l));
    return ((l + k) % 2 == 1) ? -magnitude : magnitude;
  endfunction

  localparam int unsigned PRODUCT_W = VALUE_W + H_W;
  localparam logic signed [PRODUCT_W-1:0] VALUE_MAX = (PRODUCT_W'(1) <<< (VALUE_W - 1)) - 1'b1;
  localparam logic signed [PRODUCT_W-1:0] VALUE_MIN = -(PRODUCT_W'(1) <<< (VALUE_W - 1));
  localparam logic signed [PRODUCT_W-1:0] PSI_HALF = PRODUCT_W'(1) <<< (H_FRAC - 1);
  localparam logic signed [VALUE_W-1:0] SAMPLE_MAX = VALUE_W'(32767);
  localparam logic signed [VALUE_W-1:0] SAMPLE_MIN = -VALUE_W'(32768);

  typedef logic signed [PRODUCT_W-1:0] product_t;

  function automatic logic signed [VALUE_W-1:0] saturate(input product_t value);
    if (value > VALUE_MAX) return VALUE_MAX[VALUE_W-1:0];
    if (value < VALUE_MIN) return VALUE_MIN[VALUE_W-1:0];
    return value[VALUE_W-1:0];
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] narrow(input logic signed [VALUE_W-1:0] value);
    if (value > SAMPLE_MAX) return SAMPLE_MAX[SAMPLE_W-1:0];
    if (value < SAMPLE_MIN) return SAMPLE_MIN[SAMPLE_W-1:0];
    return value[SAMPLE_W-1:0];
  endfunction

  hdp_sample_if mag_in ();
  hdp_env_if mag_out ();

  cvalue_t s_q;
  cvalue_t side_x[1:LAT_OUT];
  cvalue_t side_r[1:LAT_OUT];
  cvalue_t side_y[1:LAT_OUT];
  cvalue_t side_s[1:LAT_OUT];
  logic [FLAGS_W-1:0] side_flags[1:LAT_OUT];
  logic side_drop[1:LAT_DROP];
  logic [POS_W-1:0] position;
  logic [R_W-1:0] r_q[LAT_HORNER+1];
  poly_t horner_q[1:LAT_HORNER][K];
  logic signed [H_W+R_W-1:0] product_q[HORNER_STEPS][K];
  product_t psi_product_i[K];
  product_t psi_product_q[K];
  cvalue_t psi_now[K];
  cvalue_t psi_tap[M+LEAD][K];

  // BASIS SIGNAL
  always_ff @(posedge clk) begin
    s_q <= in_basis_on_x ? cvalue_t'(in_x) : cvalue_t'(in_y);
  end

  assign mag_in.data = '{q: narrow(s_q.q), i: narrow(s_q.i)};
  assign mag_in.side = '0;

  hdp_mag #(
      .NODES(POLY_NODES)
  ) u_mag (
      .clk(clk),
      .rst_n(rst_n),
      .in(mag_in.dst),
      .out(mag_out.src)
  );

  // SIDE DELAY LINES
  always_ff @(posedge clk) begin
    side_x[1] <= cvalue_t'(in_x);
    side_r[1] <= cvalue_t'(in_r);
    side_y[1] <= cvalue_t'(in_y);
    side_s[1] <= in_basis_on_x ? cvalue_t'(in_x) : cvalue_t'(in_y);
    for (int stage = 2; stage <= LAT_OUT; stage++) begin
      side_x[stage] <= side_x[stage-1];
      side_r[stage] <= side_r[stage-1];
      side_y[stage] <= side_y[stage-1];
      side_s[stage] <= side_s[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_flags <= '{default: '0};
    end else begin
      side_flags[1] <= in_flags;
      for (int stage = 2; stage <= LAT_OUT; stage++) side_flags[stage] <= side_flags[stage-1];
    end
  end

  // DROP FLAG
  if (DROP_DELAY >= LAT_OUT) begin : g_drop_late
    $error("DROP_DELAY must be below the basis latency");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_drop <= '{default: 1'b0};
    end else begin
      side_drop[1] <= in_drop;
      for (int stage = 2; stage <= LAT_DROP; stage++) side_drop[stage] <= side_drop[stage-1];
    end
  end

  // ENVELOPE IN Q15
  assign position = {mag_out.index, FRAC_W'(0)} + POS_W'(mag_out.frac);

  always_ff @(posedge clk) begin
    r_q[0] <= R_W'((longint'(position) * RECIP_63 + (longint'(1) << (RECIP_SHIFT - 1))) >>>
                   RECIP_SHIFT);
  end

  // HORNER STEPS
  for (genvar step = 1; step <= HORNER_STEPS; step++) begin : g_step
    localparam int unsigned L = K - step;
    for (genvar k = 1; k <= K; k++) begin : g_order
      poly_t previous;  // q_k before this step

      if (step == 1) begin : g_start
        assign previous = poly_t'(coef(k, K) <<< H_FRAC);
      end else begin : g_next
        assign previous = horner_q[2*step-2][k-1];
      end

      always_ff @(posedge clk) begin
        product_q[step-1][k-1]  <= previous * $signed({1'b0, r_q[2*step-2]});
        horner_q[2*step-1][k-1] <= previous;
      end
      always_ff @(posedge clk) begin
        horner_q[2*step][k-1] <= poly_t'(product_q[step-1][k-1] >>> 15) +
            poly_t'(coef(k, L) <<< H_FRAC);
      end
    end
    always_ff @(posedge clk) begin
      r_q[2*step-1] <= r_q[2*step-2];
      r_q[2*step]   <= r_q[2*step-1];
    end
  end

  // PSI = S Q_K
  for (genvar k = 0; k < K; k++) begin : g_psi
    always_ff @(posedge clk) begin
      psi_product_i[k] <= side_s[LAT_FRONT+LAT_HORNER].i * horner_q[LAT_HORNER][k];
      psi_product_q[k] <= side_s[LAT_FRONT+LAT_HORNER].q * horner_q[LAT_HORNER][k];
    end
    always_ff @(posedge clk) begin
      psi_now[k].i <= saturate((psi_product_i[k] + PSI_HALF) >>> H_FRAC);
      psi_now[k].q <= saturate((psi_product_q[k] + PSI_HALF) >>> H_FRAC);
    end
  end

  // MEMORY TAPS
  if (M + LEAD > 1) begin : g_tap_line
    cvalue_t psi_delay[1:M+LEAD-1][K];

    always_comb begin
      psi_tap[0] = psi_now;
      for (int m = 1; m < M + LEAD; m++) psi_tap[m] = psi_delay[m];
    end

    always_ff @(posedge clk) begin
      if (side_flags[LAT_SIDE][0]) begin
        for (int m = 1; m < M + LEAD; m++) psi_delay[m] <= psi_tap[m-1];
      end
    end
  end else begin : g_tap_now
    assign psi_tap[0] = psi_now;
  end

  for (genvar k = 0; k < K; k++) begin : g_tap_order
    for (genvar m = 0; m < M; m++) begin : g_out
      assign psi[k*M+m] = psi_tap[m+LEAD][k];
    end
  end

  // CROSS COLUMNS
  // Each order k gets its own shift, the smallest with 2^shift >= k (k + 1) / 2 = |q_k(0)|.
  function automatic int unsigned order_shift(input int unsigned order);
    int unsigned shift = 0;
    while ((1 << shift) < order * (order + 1) / 2) shift++;
    return shift;
  endfunction

  if (CROSS_TERMS > 0) begin : g_cross
    localparam int unsigned P = LAT_FRONT + LAT_HORNER;  // stage of s(t) and q(t)

    typedef logic [$clog2(Q_DEPTH+1)-1:0] q_select_t;
    typedef logic [$clog2(S_DEPTH+1)-1:0] s_select_t;

    hdp_xterm_t terms[CROSS_TERMS];
    cvalue_t s_history[S_DEPTH+1];
    poly_t q_history[Q_DEPTH+1][K];
    cvalue_t s_line[1:S_DEPTH];
    poly_t q_line[1:Q_DEPTH][K];
    s_select_t s_select[CROSS_TERMS];
    q_select_t q_select[CROSS_TERMS];
    cvalue_t s_pick[CROSS_TERMS];
    poly_t q_pick[CROSS_TERMS][K];
    product_t cross_product_i[CROSS_TERMS][K-1];
    product_t cross_product_q[CROSS_TERMS][K-1];
    cvalue_t cross_now[CROSS_TERMS][K-1];

    for (genvar e = 0; e < CROSS_TERMS; e++) begin : g_terms
      assign terms[e] = slot_terms[side_flags[P][SLOT_FLAG]][e];
    end

    // history of s and q, sample t at index 0
    always_comb begin
      s_history[0] = side_s[P];
      q_history[0] = horner_q[LAT_HORNER];
      for (int a = 1; a <= S_DEPTH; a++) s_history[a] = s_line[a];
      for (int b = 1; b <= Q_DEPTH; b++) q_history[b] = q_line[b];
    end

    always_ff @(posedge clk) begin
      if (side_flags[P][0]) begin
        for (int a = 1; a <= S_DEPTH; a++) s_line[a] <= s_history[a-1];
        for (int b = 1; b <= Q_DEPTH; b++) q_line[b] <= q_history[b-1];
      end
    end

    // Term e of the output sample t - 1 reads s(t - 1 - d) and q(t - 1 - d - l).
    for (genvar e = 0; e < CROSS_TERMS; e++) begin : g_term
      always_comb begin
        s_select[e] = s_select_t'(terms[e].delay) + s_select_t'(LEAD);
        q_select[e] = q_select_t'(signed'({1'b0, terms[e].delay}) +
                                  terms[e].offset + signed'(4'(LEAD)));
      end

      // A pairing outside the ranges never reaches a pass, and it reads zero here.
      always_comb begin
        s_pick[e] = '0;
        for (int a = 0; a <= S_DEPTH; a++) begin
          if (32'(s_select[e]) == a) s_pick[e] = s_history[a];
        end
        for (int k = 0; k < K; k++) begin
          q_pick[e][k] = '0;
          for (int b = 0; b <= Q_DEPTH; b++) begin
            if (32'(q_select[e]) == b) q_pick[e][k] = q_history[b][k];
          end
        end
      end

      for (genvar k = 2; k <= K; k++) begin : g_order
        localparam int unsigned SHIFT = H_FRAC + order_shift(k);
        localparam product_t HALF = product_t'(1) <<< (SHIFT - 1);

        always_ff @(posedge clk) begin
          if (!terms[e].enable) begin
            cross_product_i[e][k-2] <= '0;
            cross_product_q[e][k-2] <= '0;
          end else begin
            cross_product_i[e][k-2] <= s_pick[e].i * q_pick[e][k-1];
            cross_product_q[e][k-2] <= s_pick[e].q * q_pick[e][k-1];
          end
        end

        always_ff @(posedge clk) begin
          cross_now[e][k-2].i <= saturate((cross_product_i[e][k-2] + HALF) >>> SHIFT);
          cross_now[e][k-2].q <= saturate((cross_product_q[e][k-2] + HALF) >>> SHIFT);
        end

        assign psi[K*M+e*(K-1)+k-2] = cross_now[e][k-2];
      end
    end
  end

  assign out_x = side_x[LAT_OUT];
  assign out_r = side_r[LAT_OUT];
  assign out_y = side_y[LAT_OUT];
  assign out_flags = side_flags[LAT_OUT];
  assign out_drop = side_drop[LAT_DROP];

endmodule
