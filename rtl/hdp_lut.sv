// Interpolated complex gain table of one channel, with two banks and a sample-exact swap.
module hdp_lut
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL = 0,
    parameter int unsigned LUT_NODES = 32,
    parameter int unsigned WIDE_MODE = 0
) (
    input logic clk,
    input logic rst_n,
    hdp_cfg_if.unit cfg,
    hdp_tbl_wr_if.dst tbl_wr,
    hdp_bank_if.lut bank,
    hdp_sample_if.dst in,
    hdp_sample_if.src out,
    output logic out_sat  // the sample on out was clipped here
);

  if (CHANNEL >= NUM_CHANNELS) begin : g_channel_check
    $error("hdp_lut CHANNEL out of range");
  end

  localparam int unsigned LAT_GAIN = 3;  // registered read, slope, interpolation
  localparam int unsigned LAT_CMUL = 2;
  localparam int unsigned LAT_AFTER_MAG = LAT_GAIN + LAT_CMUL + 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEF_W + 1;

  if (LAT_MAG + LAT_AFTER_MAG != LAT_LUT) begin : g_latency_check
    $error("hdp_lut pipeline does not match LAT_LUT");
  end

  // LANE ROLE
  // The flush of a mode change resets the lane like rst_n. While paired, the odd lane takes the
  // writes and clears of the even channel and ignores its own.
  logic lane_rst_n;
  logic clear;
  logic [CHANNEL_W-1:0] write_channel;

  if (WIDE_MODE != 0) begin : g_wide_role
    localparam int unsigned EVEN_CHANNEL = CHANNEL - CHANNEL % 2;

    assign lane_rst_n = rst_n && !cfg.flush[CHANNEL];
    assign clear = cfg.wide[CHANNEL] ? bank.clear[EVEN_CHANNEL] : bank.clear[CHANNEL];
    assign write_channel = cfg.wide[CHANNEL] ? CHANNEL_W'(EVEN_CHANNEL) : CHANNEL_W'(CHANNEL);
  end else begin : g_narrow_role
    assign lane_rst_n = rst_n;
    assign clear = bank.clear[CHANNEL];
    assign write_channel = CHANNEL_W'(CHANNEL);
  end

  // ENVELOPE
  hdp_env_if env ();

  hdp_mag #(
      .NODES(LUT_NODES)
  ) u_mag (
      .clk(clk),
      .rst_n(lane_rst_n),
      .in(in),
      .out(env.src)
  );

  // BANK SELECT AND IDENTITY FLAGS
  logic select_q;
  logic read_bank;
  logic write_bank;
  logic [1:0] identity_q;
  logic [LUT_NODES-1:0] written_q[2];
  logic [LUT_NODES-1:0] written_next;
  logic swapped_q;
  logic write;
  logic write_q;
  logic [NODE_W-1:0] write_node_q;
  hdp_coef_t write_data_q;

  assign read_bank = select_q ^ env.side.swap_lut;

  // A write in the swap cycle goes to the bank just left, which no sample reads again.
  assign write_bank = ~read_bank;

  assign write = tbl_wr.valid && !tbl_wr.replica && tbl_wr.channel == write_channel &&
      tbl_wr.stage == STAGE_LUT && 32'(tbl_wr.node) < LUT_NODES;

  // The table arrays are not reset, so a bank stays identity until every node has been written
  // since the last reset or clear.
  always_comb begin
    written_next = written_q[write_bank];
    written_next[write_node_q[$clog2(LUT_NODES)-1:0]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!lane_rst_n) begin
      select_q   <= 1'b0;
      swapped_q  <= 1'b0;
      identity_q <= 2'b11;
      written_q  <= '{default: '0};
      write_q    <= 1'b0;
    end else begin
      select_q  <= read_bank;
      swapped_q <= read_bank != select_q;
      write_q   <= write;
      if (clear) begin
        identity_q <= 2'b11;
        written_q  <= '{default: '0};
      end else if (write_q) begin
        written_q[write_bank] <= written_next;
        if (&written_next) identity_q[write_bank] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    write_node_q <= tbl_wr.node;
    write_data_q <= tbl_wr.data;
  end

  assign bank.lut_active[CHANNEL]  = select_q;
  assign bank.lut_swapped[CHANNEL] = swapped_q;

  // TABLE
  hdp_coef_t gain;

  hdp_lut_table #(
      .NODES(LUT_NODES),
      .BANKS(2),
      .IDENTITY(COEF_ONE)
  ) u_table (
      .clk(clk),
      .wr_en(write_q),
      .wr_bank(write_bank),
      .wr_node(write_node_q),
      .wr_data(write_data_q),
      .rd_bank(read_bank),
      .rd_identity(identity_q[read_bank]),
      .rd_index(env.index),
      .rd_frac(env.frac),
      .gain(gain)
  );

  // SAMPLE ALONGSIDE THE GAIN
  hdp_iq_t data_q[LAT_GAIN];

  always_ff @(posedge clk) begin
    data_q[0] <= env.data;
    for (int unsigned stage = 1; stage < LAT_GAIN; stage++) data_q[stage] <= data_q[stage-1];
  end

  // PRODUCT
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;

  hdp_lut_cmul #(
      .PRODUCT_W(PRODUCT_W),
      .BIAS(1 << (COEF_FRAC - 1))
  ) u_cmul (
      .clk(clk),
      .sample(data_q[LAT_GAIN-1]),
      .gain(gain),
      .re(product_re),
      .im(product_im)
  );

  // ROUND AND SATURATE
  logic clip_i;
  logic clip_q;
  logic signed [SAMPLE_W-1:0] round_i;
  logic signed [SAMPLE_W-1:0] round_q;

  hdp_lut_saturate #(
      .IN_W(PRODUCT_W)
  ) u_saturate_i (
      .value  (product_re),
      .result (round_i),
      .clipped(clip_i)
  );

  hdp_lut_saturate #(
      .IN_W(PRODUCT_W)
  ) u_saturate_q (
      .value  (product_im),
      .result (round_q),
      .clipped(clip_q)
  );

  always_ff @(posedge clk) begin
    out.data.i <= round_i;
    out.data.q <= round_q;
  end

  // SIDEBAND
  hdp_side_t side_q[LAT_AFTER_MAG];
  logic sat_q;

  always_ff @(posedge clk) begin
    if (!lane_rst_n) begin
      for (int unsigned stage = 0; stage < LAT_AFTER_MAG; stage++) side_q[stage] <= '0;
      sat_q <= 1'b0;
    end else begin
      side_q[0] <= env.side;
      for (int unsigned stage = 1; stage < LAT_AFTER_MAG; stage++) side_q[stage] <= side_q[stage-1];
      sat_q <= (clip_i | clip_q) && side_q[LAT_AFTER_MAG-2].valid;
    end
  end

  assign out.side = side_q[LAT_AFTER_MAG-1];
  assign out_sat  = sat_q;

endmodule
