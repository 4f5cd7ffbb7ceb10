// Memory-polynomial datapath with per-tap interpolated tables, shared by the actuator and the replica.
module hdp_mpoly_core
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 0,
    parameter int unsigned BANKS = 2,
    parameter bit WIDE_MODE = 1'b0,  // taps can read the partner lane
    parameter bit ODD_LANE = 1'b0,
    // line lengths of the ports, derived from the above
    parameter int unsigned DATA_LINE = MEMORY_DEPTH + 3,
    parameter int unsigned ENVELOPE_LINE = MEMORY_DEPTH +
        (CROSS_TERMS > 0 ? XTERM_LEAD + XTERM_LAG_MAX : 0)
) (
    input logic clk,
    input logic rst_n,
    input logic wide,   // the lane is paired

    // table writes into the shadow bank, or the only bank
    input logic                      wr_en,
    input logic                      wr_cross,     // tap is a cross term
    input logic         [       1:0] wr_tap,
    input logic         [NODE_W-1:0] wr_node,
    input hdp_coef_t                 wr_data,
    input logic                      pairing_wr,   // pairing of the same bank as wr_en
    input hdp_pairing_t              pairing,
    input logic                      set_identity, // pulse, every bank reads as identity

    input hdp_iq_t   in_data,
    input hdp_side_t in_side,

    output hdp_iq_t   out_data,
    output hdp_side_t out_side,
    output logic      out_sat,   // the sample on out_data was clipped here
    output logic      active,    // bank the sample path reads
    output logic      swapped,   // pulse, first cycle with the new active bank

    // lines of the partner lane, head first, and its bank
    input hdp_iq_t partner_data[DATA_LINE],
    input logic [NODE_W-1:0] partner_index[ENVELOPE_LINE],
    input logic [FRAC_W:0] partner_frac[ENVELOPE_LINE],
    input logic partner_select,
    input logic partner_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0] partner_identity,  // read by the checker only
    input hdp_pairing_t partner_pairing[2],
    /* verilator lint_on UNUSEDSIGNAL */

    // own lines and bank state for the partner lane
    output hdp_iq_t line_data[DATA_LINE],
    output logic [NODE_W-1:0] line_index[ENVELOPE_LINE],
    output logic [FRAC_W:0] line_frac[ENVELOPE_LINE],
    output logic head_tag,  // swap_poly of the sample at the line head
    output logic [1:0] identity,
    output hdp_pairing_t pairing_state[2]
);

  localparam bit HAS_CROSS = CROSS_TERMS > 0;
  localparam int unsigned LAT_GAIN = 3;  // registered read, slope, interpolation
  localparam int unsigned LAT_CMUL = 2;
  localparam int unsigned LAT_SUM = HAS_CROSS ? 4 : 3;  // pair sums, totals, saturation
  localparam int unsigned LAT_AFTER_MAG = LAT_GAIN + LAT_CMUL + LAT_SUM;
  localparam int unsigned TAP_W = SAMPLE_W + COEF_W + 1;
  localparam int unsigned PAIR_W = TAP_W + 1;
  localparam int unsigned SUM_W = TAP_W + 2;
  localparam int unsigned TOTAL_W = HAS_CROSS ? TAP_W + 4 : SUM_W;
  localparam int unsigned PAIRS = (MEMORY_DEPTH + 1) / 2;
  localparam int unsigned CROSS_PAIRS = (CROSS_TERMS + 1) / 2;
  localparam int unsigned DATA_DELAY = MEMORY_DEPTH - 1 + LAT_GAIN;
  localparam int unsigned INDEX_DEPTH = HAS_CROSS ? MEMORY_DEPTH + XTERM_LEAD + XTERM_LAG_MAX :
      MEMORY_DEPTH;
  localparam int unsigned TABLES = MEMORY_DEPTH + CROSS_TERMS;
  localparam int unsigned ENTRIES = TABLES * POLY_NODES;  // every node of every table
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned LANE = ODD_LANE ? 1 : 0;

  if (DATA_DELAY + 1 != DATA_LINE || INDEX_DEPTH != ENVELOPE_LINE) begin : g_line_check
    $error("hdp_mpoly_core data line does not match its ports");
  end
  if (LAT_MAG + LAT_AFTER_MAG != lat_mpoly(CROSS_TERMS)) begin : g_latency_check
    $error("hdp_mpoly_core pipeline does not match lat_mpoly");
  end
  if (MEMORY_DEPTH < 1 || MEMORY_DEPTH > MEMORY_DEPTH_MAX) begin : g_depth_check
    $error("hdp_mpoly_core MEMORY_DEPTH out of range");
  end
  if (CROSS_TERMS > CROSS_TERMS_MAX) begin : g_cross_check
    $error("hdp_mpoly_core CROSS_TERMS out of range");
  end

  // ENVELOPE
  hdp_sample_if mag_in ();
  hdp_env_if mag_out ();

  assign mag_in.data = in_data;
  assign mag_in.side = in_side;

  hdp_mag #(
      .NODES(POLY_NODES)
  ) u_mag (
      .clk(clk),
      .rst_n(rst_n),
      .in(mag_in.dst),
      .out(mag_out.src)
  );

  // BANK SELECT AND IDENTITY FLAGS
  logic select_q;
  logic read_bank;
  logic [1:0] identity_q;
  logic [ENTRIES-1:0] written_q[2];
  logic [ENTRIES-1:0] written_next;
  logic swapped_q;
  logic write_q;
  logic write_in_range;
  logic write_cross_q;
  logic [1:0] write_tap_q;
  logic [NODE_W-1:0] write_node_q;
  logic [ENTRY_W-1:0] write_entry;
  hdp_coef_t write_data_q;
  logic write_bank;
  logic split;  // the odd lane already reads the other bank

  if (BANKS == 2) begin : g_swap
    assign read_bank = select_q ^ mag_out.side.swap_poly;
  end else begin : g_fixed
    assign read_bank = 1'b0;
  end

  // A write in the swap cycle goes to the bank just left, which no sample reads again. At an odd
  // swap sample the odd lane swaps one cycle before the even lane, so a paired even lane writes
  // the bank that the odd lane left. It reads that bank for the last time in the same cycle, and
  // the RAM returns the old word then.
  if (BANKS == 2 && WIDE_MODE && !ODD_LANE) begin : g_pair_write_bank
    assign write_bank = wide ? ~(partner_select ^ partner_tag) : ~read_bank;
    assign split = wide && (partner_select ^ partner_tag) != read_bank;
  end else if (BANKS == 2) begin : g_write_bank
    logic unused_partner_bank;

    assign write_bank = ~read_bank;
    assign split = 1'b0;
    assign unused_partner_bank = ^{partner_select, partner_tag};
  end else begin : g_one_bank
    logic unused_partner_bank;

    assign write_bank = 1'b0;
    assign split = 1'b0;
    assign unused_partner_bank = ^{partner_select, partner_tag};
  end

  if (HAS_CROSS) begin : g_cross_entry
    assign write_in_range = write_cross_q ? 32'(write_tap_q) < CROSS_TERMS :
        32'(write_tap_q) < MEMORY_DEPTH;
    assign write_entry = ENTRY_W'({
      write_cross_q ? 3'(MEMORY_DEPTH) + 3'(write_tap_q) : 3'(write_tap_q), write_node_q
    });
  end else begin : g_memory_entry
    assign write_in_range = 32'(write_tap_q) < MEMORY_DEPTH;
    assign write_entry = ENTRY_W'({write_tap_q, write_node_q});
  end

  // The tables are not reset, so a bank stays identity until every node of every table has been
  // written since the last reset or identity setting.
  always_comb begin
    written_next = written_q[write_bank];
    written_next[write_entry] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q   <= 1'b0;
      swapped_q  <= 1'b0;
      identity_q <= 2'b11;
      written_q  <= '{default: '0};
      write_q    <= 1'b0;
    end else begin
      select_q  <= read_bank;
      swapped_q <= read_bank != select_q;
      write_q   <= wr_en;
      if (set_identity) begin
        identity_q <= 2'b11;
        written_q  <= '{default: '0};
      end else if (write_q && write_in_range) begin
        written_q[write_bank] <= written_next;
        if (&written_next) identity_q[write_bank] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    write_cross_q <= wr_cross;
    write_tap_q   <= wr_tap;
    write_node_q  <= wr_node;
    write_data_q  <= wr_data;
  end

  assign active  = select_q;
  assign swapped = swapped_q;

  // TAP DELAY LINES
  // With cross terms the index line runs from the lead v(n+1) back to v(n-M-2), one cycle after
  // the memory taps of the same output have read.
  hdp_iq_t data_q[DATA_DELAY+1];
  logic [NODE_W-1:0] index_q[INDEX_DEPTH];
  logic [FRAC_W:0] frac_q[INDEX_DEPTH];
  hdp_iq_t data_line[1:DATA_DELAY];

  always_comb begin
    data_q[0] = mag_out.data;
    for (int unsigned stage = 1; stage <= DATA_DELAY; stage++) data_q[stage] = data_line[stage];
  end

  always_ff @(posedge clk) begin
    for (int unsigned stage = 1; stage <= DATA_DELAY; stage++) data_line[stage] <= data_q[stage-1];
  end

  if (INDEX_DEPTH > 1) begin : g_index_line
    logic [NODE_W-1:0] index_line[1:INDEX_DEPTH-1];
    logic [  FRAC_W:0] frac_line [1:INDEX_DEPTH-1];

    always_comb begin
      index_q[0] = mag_out.index;
      frac_q[0]  = mag_out.frac;
      for (int unsigned tap = 1; tap < INDEX_DEPTH; tap++) begin
        index_q[tap] = index_line[tap];
        frac_q[tap]  = frac_line[tap];
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned tap = 1; tap < INDEX_DEPTH; tap++) begin
        index_line[tap] <= index_q[tap-1];
        frac_line[tap]  <= frac_q[tap-1];
      end
    end
  end else begin : g_index_now
    assign index_q[0] = mag_out.index;
    assign frac_q[0]  = mag_out.frac;
  end

  // PARTNER LINES
  assign head_tag = mag_out.side.swap_poly;
  assign identity = identity_q;

  for (genvar position = 0; position <= DATA_DELAY; position++) begin : g_export_data
    assign line_data[position] = data_q[position];
  end

  for (genvar position = 0; position < INDEX_DEPTH; position++) begin : g_export_index
    assign line_index[position] = index_q[position];
    assign line_frac[position]  = frac_q[position];
  end

  // TAP SOURCES
  // A paired lane's lines hold its own samples, one per beat. The combined sample j places behind
  // the head is on the own line at j/2 for an even j, and on the partner's line otherwise. The data
  // taps read three beats (six samples) after the head, and the cross taps read their envelope one
  // beat after the memory taps.
  hdp_iq_t data_tap[DATA_DELAY+1];
  logic [NODE_W-1:0] index_tap[MEMORY_DEPTH];
  logic [FRAC_W:0] frac_tap[MEMORY_DEPTH];
  /* verilator lint_off UNUSEDSIGNAL */  // read by the cross taps only
  logic [NODE_W-1:0] index_cross[INDEX_DEPTH];
  logic [FRAC_W:0] frac_cross[INDEX_DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar position = 0; position <= DATA_DELAY; position++) begin : g_data_tap
    localparam int unsigned BACK = position + LAT_GAIN;

    if (!WIDE_MODE || position < LAT_GAIN) begin : g_own
      assign data_tap[position] = data_q[position];
    end else if (BACK % 2 == 0) begin : g_even
      assign data_tap[position] = wide ? data_q[BACK/2] : data_q[position];
    end else begin : g_odd
      assign data_tap[position] = wide ? partner_data[(BACK+1)/2-LANE] : data_q[position];
    end
  end

  for (genvar position = 0; position < MEMORY_DEPTH; position++) begin : g_index_tap
    if (!WIDE_MODE || position == 0) begin : g_own
      assign index_tap[position] = index_q[position];
      assign frac_tap[position]  = frac_q[position];
    end else if (position % 2 == 0) begin : g_even
      assign index_tap[position] = wide ? index_q[position/2] : index_q[position];
      assign frac_tap[position]  = wide ? frac_q[position/2] : frac_q[position];
    end else begin : g_odd
      assign index_tap[position] = wide ? partner_index[(position+1)/2-LANE] : index_q[position];
      assign frac_tap[position]  = wide ? partner_frac[(position+1)/2-LANE] : frac_q[position];
    end
  end

  for (genvar position = 0; position < INDEX_DEPTH; position++) begin : g_index_cross
    localparam int unsigned BACK = position + 1;

    if (!WIDE_MODE || !HAS_CROSS) begin : g_own
      assign index_cross[position] = index_q[position];
      assign frac_cross[position]  = frac_q[position];
    end else if (BACK % 2 == 0) begin : g_even
      assign index_cross[position] = wide ? index_q[BACK/2] : index_q[position];
      assign frac_cross[position]  = wide ? frac_q[BACK/2] : frac_q[position];
    end else begin : g_odd
      assign index_cross[position] = wide ? partner_index[(BACK+1)/2-LANE] : index_q[position];
      assign frac_cross[position]  = wide ? partner_frac[(BACK+1)/2-LANE] : frac_q[position];
    end
  end

  // Positions that no tap of this lane reads from its partner.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_DELAY:0] unused_data;
  logic [INDEX_DEPTH-1:0] unused_index;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar position = 0; position <= DATA_DELAY; position++) begin : g_unused_data
    assign unused_data[position] = ^partner_data[position];
  end

  for (genvar position = 0; position < INDEX_DEPTH; position++) begin : g_unused_index
    assign unused_index[position] = ^{partner_index[position], partner_frac[position]};
  end

  if (!WIDE_MODE) begin : g_no_partner
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_partner;  // no partner lane in this build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_partner = ^{wide, partner_select, partner_tag};
  end

  // TAP TABLES AND PRODUCTS
  logic memory_write;
  logic signed [TAP_W-1:0] tap_re[MEMORY_DEPTH];
  logic signed [TAP_W-1:0] tap_im[MEMORY_DEPTH];

  assign memory_write = HAS_CROSS ? write_q && !write_cross_q : write_q;

  for (genvar tap = 0; tap < MEMORY_DEPTH; tap++) begin : g_tap
    hdp_coef_t gain;

    hdp_lut_table #(
        .NODES(POLY_NODES),
        .BANKS(BANKS),
        .IDENTITY(tap == 0 ? COEF_ONE : '0)
    ) u_table (
        .clk(clk),
        .wr_en(memory_write && write_tap_q == 2'(tap)),
        .wr_bank(write_bank),
        .wr_node(write_node_q),
        .wr_data(write_data_q),
        .rd_bank(read_bank),
        .rd_identity(identity_q[read_bank]),
        .rd_index(index_tap[tap]),
        .rd_frac(frac_tap[tap]),
        .gain(gain)
    );

    hdp_lut_cmul u_cmul (
        .clk(clk),
        .sample(data_tap[tap+LAT_GAIN]),
        .gain(gain),
        .re(tap_re[tap]),
        .im(tap_im[tap])
    );
  end

  // TAP SUM
  logic signed [PAIR_W-1:0] pair_re_q[PAIRS];
  logic signed [PAIR_W-1:0] pair_im_q[PAIRS];
  logic signed [ SUM_W-1:0] sum_re;
  logic signed [ SUM_W-1:0] sum_im;
  logic signed [ SUM_W-1:0] sum_re_q;
  logic signed [ SUM_W-1:0] sum_im_q;

  always_ff @(posedge clk) begin
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      if (2 * pair + 1 < MEMORY_DEPTH) begin
        pair_re_q[pair] <= PAIR_W'(tap_re[2*pair]) + PAIR_W'(tap_re[2*pair+1]);
        pair_im_q[pair] <= PAIR_W'(tap_im[2*pair]) + PAIR_W'(tap_im[2*pair+1]);
      end else begin
        pair_re_q[pair] <= PAIR_W'(tap_re[2*pair]);
        pair_im_q[pair] <= PAIR_W'(tap_im[2*pair]);
      end
    end
  end

  always_comb begin
    sum_re = SUM_W'(1 << (COEF_FRAC - 1));
    sum_im = SUM_W'(1 << (COEF_FRAC - 1));
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      sum_re = sum_re + SUM_W'(pair_re_q[pair]);
      sum_im = sum_im + SUM_W'(pair_im_q[pair]);
    end
  end

  always_ff @(posedge clk) begin
    sum_re_q <= sum_re;
    sum_im_q <= sum_im;
  end

  // CROSS TERMS
  logic signed [TOTAL_W-1:0] result_re;
  logic signed [TOTAL_W-1:0] result_im;

  if (HAS_CROSS) begin : g_cross
    logic signed [PAIR_W-1:0] cross_re[CROSS_PAIRS];
    logic signed [PAIR_W-1:0] cross_im[CROSS_PAIRS];
    logic signed [TOTAL_W-1:0] total_re;
    logic signed [TOTAL_W-1:0] total_im;
    logic signed [TOTAL_W-1:0] total_re_q;
    logic signed [TOTAL_W-1:0] total_im_q;

    hdp_mpoly_cross #(
        .MEMORY_DEPTH(MEMORY_DEPTH),
        .CROSS_TERMS(CROSS_TERMS),
        .BANKS(BANKS),
        .INDEX_DEPTH(INDEX_DEPTH),
        .DATA_DEPTH(DATA_DELAY + 1),
        .PAIR_W(PAIR_W),
        .CROSS_PAIRS(CROSS_PAIRS)
    ) u_cross (
        .clk(clk),
        .rst_n(rst_n),
        .set_identity(set_identity),
        .pairing_wr(pairing_wr),
        .pairing(pairing),
        .wr_en(write_q && write_cross_q),
        .wr_bank(write_bank),
        .wr_tap(write_tap_q),
        .wr_node(write_node_q),
        .wr_data(write_data_q),
        .rd_bank(read_bank),
        .rd_identity(identity_q[read_bank]),
        .rd_split(split),
        .index(index_cross),
        .frac(frac_cross),
        .data(data_tap),
        .pair_re(cross_re),
        .pair_im(cross_im),
        .pairing_state(pairing_state)
    );

    // The memory taps read one cycle before the cross taps of the same output, so their total
    // arrives here together with the cross pairs.
    always_comb begin
      total_re = TOTAL_W'(sum_re_q);
      total_im = TOTAL_W'(sum_im_q);
      for (int unsigned pair = 0; pair < CROSS_PAIRS; pair++) begin
        total_re = total_re + TOTAL_W'(cross_re[pair]);
        total_im = total_im + TOTAL_W'(cross_im[pair]);
      end
    end

    always_ff @(posedge clk) begin
      total_re_q <= total_re;
      total_im_q <= total_im;
    end

    assign result_re = total_re_q;
    assign result_im = total_im_q;
  end else begin : g_no_cross
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cross;  // cross writes and pairings have no table in this build
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_cross = ^{write_cross_q, pairing_wr, pairing, split};
    assign pairing_state = '{default: PAIRING_NONE};

    assign result_re = sum_re_q;
    assign result_im = sum_im_q;
  end

  // ROUND AND SATURATE
  logic clip_i;
  logic clip_q;
  logic signed [SAMPLE_W-1:0] round_i;
  logic signed [SAMPLE_W-1:0] round_q;

  hdp_lut_saturate #(
      .IN_W(TOTAL_W)
  ) u_saturate_i (
      .value  (result_re),
      .result (round_i),
      .clipped(clip_i)
  );

  hdp_lut_saturate #(
      .IN_W(TOTAL_W)
  ) u_saturate_q (
      .value  (result_im),
      .result (round_q),
      .clipped(clip_q)
  );

  always_ff @(posedge clk) begin
    out_data.i <= round_i;
    out_data.q <= round_q;
  end

  // SIDEBAND
  hdp_side_t side_q[LAT_AFTER_MAG];
  logic sat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < LAT_AFTER_MAG; stage++) side_q[stage] <= '0;
      sat_q <= 1'b0;
    end else begin
      side_q[0] <= mag_out.side;
      for (int unsigned stage = 1; stage < LAT_AFTER_MAG; stage++) side_q[stage] <= side_q[stage-1];
      sat_q <= (clip_i | clip_q) && side_q[LAT_AFTER_MAG-2].valid;
    end
  end

  assign out_side = side_q[LAT_AFTER_MAG-1];
  assign out_sat  = sat_q;

endmodule
