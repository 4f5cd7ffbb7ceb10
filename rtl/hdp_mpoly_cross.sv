// Cross taps of the polynomial stage, one cycle behind the memory taps of the same output.
module hdp_mpoly_cross
  import hdp_pkg::*;
#(
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned BANKS = 2,
    parameter int unsigned INDEX_DEPTH = MEMORY_DEPTH + XTERM_LEAD + XTERM_LAG_MAX,
    parameter int unsigned DATA_DEPTH = MEMORY_DEPTH + 3,
    parameter int unsigned PAIR_W = SAMPLE_W + COEF_W + 2,
    parameter int unsigned CROSS_PAIRS = (CROSS_TERMS + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic set_identity,  // pulse, both pairings to all disabled

    // pairing of the shadow bank, presented with the table writes
    input logic         pairing_wr,
    input hdp_pairing_t pairing,

    // landing write of the memory taps, moved one cycle later here
    input logic                   wr_en,
    input logic                   wr_bank,  // shadow bank in the landing cycle
    input logic      [       1:0] wr_tap,
    input logic      [NODE_W-1:0] wr_node,
    input hdp_coef_t              wr_data,

    // bank read by the memory taps of the same output
    input logic rd_bank,
    input logic rd_identity,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rd_split,  // the odd lane of the pair reads the other bank, for the checker
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    [NODE_W-1:0] index[INDEX_DEPTH],  // index[0] is the lead, v(n+1)
    input logic    [  FRAC_W:0] frac [INDEX_DEPTH],
    input hdp_iq_t              data [ DATA_DEPTH],

    output logic signed [PAIR_W-1:0] pair_re[CROSS_PAIRS],
    output logic signed [PAIR_W-1:0] pair_im[CROSS_PAIRS],
    output hdp_pairing_t pairing_state[2]
);

  localparam int unsigned LAT_GAIN = 3;
  localparam int unsigned TAP_W = SAMPLE_W + COEF_W + 1;
  localparam int unsigned POSITION_W = $clog2(INDEX_DEPTH);
  localparam int unsigned DELAY_W = MEMORY_DEPTH > 1 ? $clog2(MEMORY_DEPTH) : 1;

  if (INDEX_DEPTH != MEMORY_DEPTH + XTERM_LEAD + XTERM_LAG_MAX ||
      DATA_DEPTH != MEMORY_DEPTH + LAT_GAIN) begin : g_line_check
    $error("hdp_mpoly_cross delay lines do not match the memory depth");
  end

  // TERM DECODE
  // A term whose delay or offset is out of range is read as disabled.
  typedef struct packed {
    logic enable;
    logic [DELAY_W-1:0] delay;
    logic [POSITION_W-1:0] position;  // 1 + d + l on the index line
  } term_t;

  function automatic term_t decode(input hdp_xterm_t xterm);
    term_t term;
    logic offset_legal;
    logic [POSITION_W-1:0] position;
    offset_legal = xterm.offset == -3'sd1 || xterm.offset == 3'sd1 || xterm.offset == 3'sd2 ||
        xterm.offset == 3'sd3;
    position = POSITION_W'(xterm.delay) + POSITION_W'(xterm.offset) + POSITION_W'(1);
    term.enable = xterm.enable && offset_legal && 32'(xterm.delay) < MEMORY_DEPTH;
    term.delay = term.enable ? DELAY_W'(xterm.delay) : '0;
    term.position = term.enable ? position : '0;
    return term;
  endfunction

  // PAIRING OF EACH BANK
  // The pairing lands in the cycle that the memory taps' writes land, in the same bank.
  hdp_pairing_t pairing_q[2];
  logic pairing_write_q;
  hdp_pairing_t pairing_data_q;
  hdp_pairing_t read_pairing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairing_q <= '{default: PAIRING_NONE};
      pairing_write_q <= 1'b0;
    end else begin
      pairing_write_q <= pairing_wr;
      if (set_identity) pairing_q <= '{default: PAIRING_NONE};
      else if (pairing_write_q) pairing_q[wr_bank] <= pairing_data_q;
    end
  end

  always_ff @(posedge clk) pairing_data_q <= pairing;

  assign read_pairing  = pairing_q[rd_bank];
  assign pairing_state = pairing_q;

  // BANK SNAPSHOT
  // Bank, identity flag and pairing are taken from the memory taps' read, so all taps of one output
  // use one bank even when a swap, a write or a clear lands in between.
  logic bank_q;
  logic identity_q;
  logic [CROSS_TERMS-1:0] enable_q;
  logic [DELAY_W-1:0] delay_q[CROSS_TERMS];
  logic [POSITION_W-1:0] position_q[CROSS_TERMS];
  term_t decoded[CROSS_TERMS];

  always_comb begin
    for (int unsigned term = 0; term < CROSS_TERMS; term++)
    decoded[term] = decode(read_pairing[term]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q     <= 1'b0;
      identity_q <= 1'b1;
      enable_q   <= '0;
      delay_q    <= '{default: '0};
      position_q <= '{default: '0};
    end else begin
      bank_q     <= rd_bank;
      identity_q <= rd_identity;
      for (int unsigned term = 0; term < CROSS_TERMS; term++) begin
        enable_q[term]   <= decoded[term].enable;
        delay_q[term]    <= decoded[term].delay;
        position_q[term] <= decoded[term].position;
      end
    end
  end

  // WRITE LANDING
  // The write lands one cycle after the memory taps' write, in the bank they wrote. The cross read
  // runs one cycle late as well, so it never meets the write on one bank.
  logic write_q;
  logic write_bank_q;
  logic [1:0] write_tap_q;
  logic [NODE_W-1:0] write_node_q;
  hdp_coef_t write_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) write_q <= 1'b0;
    else write_q <= wr_en;
  end

  always_ff @(posedge clk) begin
    write_bank_q <= wr_bank;
    write_tap_q  <= wr_tap;
    write_node_q <= wr_node;
    write_data_q <= wr_data;
  end

  // CROSS TABLES AND PRODUCTS
  hdp_coef_t gain[CROSS_TERMS];
  hdp_iq_t sample_q[CROSS_TERMS];
  logic signed [TAP_W-1:0] tap_re[CROSS_TERMS];
  logic signed [TAP_W-1:0] tap_im[CROSS_TERMS];

  for (genvar term = 0; term < CROSS_TERMS; term++) begin : g_term
    logic [1:0] select_enable_q;
    logic [DELAY_W-1:0] select_delay_q[2];
    logic [NODE_W-1:0] read_index;
    logic [FRAC_W:0] read_frac;
    hdp_iq_t sample;

    // envelope select over the positions of the line only
    always_comb begin
      read_index = '0;
      read_frac  = '0;
      for (int unsigned position = 0; position < INDEX_DEPTH; position++) begin
        if (32'(position_q[term]) == position) begin
          read_index = index[position];
          read_frac  = frac[position];
        end
      end
    end

    hdp_lut_table #(
        .NODES(POLY_NODES),
        .BANKS(BANKS),
        .IDENTITY('0)
    ) u_table (
        .clk(clk),
        .wr_en(write_q && write_tap_q == 2'(term)),
        .wr_bank(write_bank_q),
        .wr_node(write_node_q),
        .wr_data(write_data_q),
        .rd_bank(bank_q),
        .rd_identity(identity_q),
        .rd_index(read_index),
        .rd_frac(read_frac),
        .gain(gain[term])
    );

    // data select, a zero sample for a disabled term
    always_comb begin
      sample = '0;
      for (int unsigned delay = 0; delay < MEMORY_DEPTH; delay++) begin
        if (select_enable_q[1] && 32'(select_delay_q[1]) == delay) sample = data[delay+LAT_GAIN];
      end
    end

    always_ff @(posedge clk) begin
      select_enable_q <= {select_enable_q[0], enable_q[term]};
      select_delay_q[0] <= delay_q[term];
      select_delay_q[1] <= select_delay_q[0];
      sample_q[term] <= sample;
    end

    hdp_lut_cmul u_cmul (
        .clk(clk),
        .sample(sample_q[term]),
        .gain(gain[term]),
        .re(tap_re[term]),
        .im(tap_im[term])
    );
  end

  // PAIR SUMS
  always_ff @(posedge clk) begin
    for (int unsigned pair = 0; pair < CROSS_PAIRS; pair++) begin
      if (2 * pair + 1 < CROSS_TERMS) begin
        pair_re[pair] <= PAIR_W'(tap_re[2*pair]) + PAIR_W'(tap_re[2*pair+1]);
        pair_im[pair] <= PAIR_W'(tap_im[2*pair]) + PAIR_W'(tap_im[2*pair+1]);
      end else begin
        pair_re[pair] <= PAIR_W'(tap_re[2*pair]);
        pair_im[pair] <= PAIR_W'(tap_im[2*pair]);
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lines;  // the data line head and the pairing bytes above CROSS_TERMS
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_lines = ^{data[0], data[1], data[2], read_pairing};

endmodule
