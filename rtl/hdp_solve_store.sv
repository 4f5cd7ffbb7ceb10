// Float coefficient copies that mirror the actuator banks, with identity flags and the readback window.
module hdp_solve_store
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned NUM_COEFS = 15,
    parameter int unsigned CROSS_COEFS = 8,  // (K - 1) C
    parameter int unsigned LUT_NODES = 32,
    localparam int unsigned CH_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CHANNELS-1:0] clear,
    input logic [NUM_CHANNELS-1:0] poly_active,
    input logic [NUM_CHANNELS-1:0] lut_active,
    input logic                    job_busy,

    // engine access, active copy read and shadow copy write
    input  logic                     rd_en,
    input  logic                     rd_lut,       // table copy, else polynomial copy
    input  logic        [  CH_W-1:0] rd_channel,
    input  logic        [NODE_W-1:0] rd_index,
    output hdp_cfloat_t              rd_data,
    output logic                     rd_identity,  // with rd_data
    input  logic                     wr_en,
    input  logic                     wr_lut,
    input  logic        [  CH_W-1:0] wr_channel,
    input  logic        [NODE_W-1:0] wr_index,
    input  hdp_cfloat_t              wr_data,
    input  logic                     wr_zero,      // a coefficient of a disabled cross term
    input  hdp_pairing_t             wr_pairing,   // kept with every polynomial store
    output hdp_pairing_t             active_pairing,  // of rd_channel, none for an identity copy

    hdp_win_if.slave win
);

  localparam int unsigned ENTRY_W = 6;
  localparam int unsigned DEPTH = NUM_CHANNELS * 4 * (1 << ENTRY_W);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam logic [9:0] WIN_POLY_SHADOW = 10'h040;
  localparam logic [9:0] WIN_LUT_ACTIVE = 10'h080;
  localparam logic [9:0] WIN_LUT_SHADOW = 10'h100;
  localparam logic [9:0] WIN_END = 10'h180;
  localparam logic [9:0] WIN_CROSS_ACTIVE = 10'h180;
  localparam logic [9:0] WIN_CROSS_SHADOW = 10'h1C0;
  localparam logic [9:0] WIN_PAIRING_ACTIVE = 10'h200;
  localparam logic [9:0] WIN_PAIRING_SHADOW = 10'h201;
  localparam logic [ENTRY_W-1:0] CROSS_ENTRY = 6'd32;  // cross coefficient i at entry 32 + i
  localparam logic HAS_CROSS = CROSS_COEFS > 0;

  // The one-channel build has no channel bits, so the cast drops the always-zero channel.
  function automatic logic [ADDR_W-1:0] store_addr(input logic [CH_W-1:0] channel, input logic lut,
                                                   input logic copy,
                                                   input logic [ENTRY_W-1:0] entry);
    store_addr = ADDR_W'({channel, lut, copy, entry});
  endfunction

  // IDENTITY FLAGS
  logic [NUM_CHANNELS-1:0][1:0] poly_identity;
  logic [NUM_CHANNELS-1:0][1:0] lut_identity;
  logic wr_copy;
  logic rd_copy;
  hdp_pairing_t [NUM_CHANNELS-1:0][1:0] pairing_q;

  assign wr_copy = wr_lut ? !lut_active[wr_channel] : !poly_active[wr_channel];
  assign rd_copy = rd_lut ? lut_active[rd_channel] : poly_active[rd_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poly_identity <= '1;
      lut_identity  <= '1;
      pairing_q     <= '0;
    end else begin
      if (wr_en && !wr_lut) begin
        poly_identity[wr_channel][wr_copy] <= 1'b0;
        pairing_q[wr_channel][wr_copy] <= wr_pairing;
      end
      if (wr_en && wr_lut) lut_identity[wr_channel][wr_copy] <= 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (clear[channel]) begin
          poly_identity[channel] <= '1;
          lut_identity[channel]  <= '1;
        end
      end
    end
  end

  assign active_pairing = poly_identity[rd_channel][poly_active[rd_channel]] ? PAIRING_NONE :
      pairing_q[rd_channel][poly_active[rd_channel]];

  // WINDOW DECODE
  logic win_accept;
  logic win_pending;
  logic [CHANNEL_W-1:0] win_channel;
  logic [9:0] win_offset;
  logic win_poly;
  logic win_lut;
  logic win_shadow;
  logic [ENTRY_W-1:0] win_entry;
  logic win_mapped;
  logic win_copy;
  logic win_identity;
  logic win_cross;
  logic win_pairing;
  hdp_pairing_t win_pairing_value;

  always_comb begin
    win_accept = win.req && !win_pending;
    win_channel = win.addr[12:10];
    win_offset = win.addr[9:0];
    win_cross = (win_offset >= WIN_CROSS_ACTIVE) && (win_offset < WIN_PAIRING_ACTIVE);
    win_pairing = (win_offset == WIN_PAIRING_ACTIVE) || (win_offset == WIN_PAIRING_SHADOW);
    win_poly = (win_offset < WIN_LUT_ACTIVE) || win_cross || win_pairing;
    win_lut = (win_offset >= WIN_LUT_ACTIVE) && (win_offset < WIN_END);
    if (win_pairing) win_shadow = win_offset[0];
    else if (win_cross) win_shadow = win_offset >= WIN_CROSS_SHADOW;
    else win_shadow = win_poly ? win_offset >= WIN_POLY_SHADOW : win_offset >= WIN_LUT_SHADOW;
    if (win_cross) win_entry = CROSS_ENTRY + ENTRY_W'(win_offset[5:1]);
    else win_entry = win_poly ? {1'b0, win_offset[5:1]} : win_offset[6:1];
    /* verilator lint_off UNSIGNED */  // a build without cross terms maps no cross coefficient
    win_mapped = (32'(win_channel) < NUM_CHANNELS) && (
        (win_cross && (32'(win_offset[5:1]) < CROSS_COEFS)) || (win_pairing && HAS_CROSS) ||
        (win_poly && !win_cross && !win_pairing && (32'(win_entry) < NUM_COEFS)) ||
        (win_lut && (32'(win_entry) < LUT_NODES)));
    /* verilator lint_on UNSIGNED */
    win_copy = (win_lut ? lut_active[win_channel[CH_W-1:0]] : poly_active[win_channel[CH_W-1:0]])
        ^ win_shadow;
    win_pairing_value = pairing_q[win_channel[CH_W-1:0]][win_copy];
    win_identity = win_lut ? lut_identity[win_channel[CH_W-1:0]][win_copy] :
        poly_identity[win_channel[CH_W-1:0]][win_copy];
  end

  // RAM PORT
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  hdp_cfloat_t ram_rdata;

  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = '0;
    if (wr_en) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = store_addr(wr_channel, wr_lut, wr_copy, ENTRY_W'(wr_index));
    end else if (rd_en) begin
      ram_en   = 1'b1;
      ram_addr = store_addr(rd_channel, rd_lut, rd_copy, ENTRY_W'(rd_index));
    end else if (win_accept && !job_busy && win_mapped && !win_identity && !win_pairing) begin
      ram_en   = 1'b1;
      ram_addr = store_addr(win_channel[CH_W-1:0], win_lut, win_copy, win_entry);
    end
  end

  hdp_ram_sp #(
      .WIDTH(2 * FP_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(wr_zero ? '0 : wr_data),
      .rdata(ram_rdata)
  );

  // ENGINE READ
  always_ff @(posedge clk) begin
    if (rd_en)
      rd_identity <= rd_lut ? lut_identity[rd_channel][rd_copy] :
        poly_identity[rd_channel][rd_copy];
  end

  assign rd_data = ram_rdata;

  // WINDOW REPLY
  typedef enum logic [1:0] {
    WR_ZERO,
    WR_ONE,
    WR_RAM,
    WR_PAIRING
  } win_reply_e;

  win_reply_e win_reply;
  logic [31:0] win_pairing_word;
  logic win_err;
  logic win_imag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_pending <= 1'b0;
    end else begin
      win_pending <= win_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (win_accept) begin
      win_err  <= job_busy;
      win_imag <= win_offset[0];
      win_pairing_word <= pairing_to_word(win_pairing_value);
      if (job_busy || !win_mapped) win_reply <= WR_ZERO;
      else if (win_pairing) win_reply <= win_identity ? WR_ZERO : WR_PAIRING;
      else if (!win_identity) win_reply <= WR_RAM;
      else if (win_lut || (win_entry == '0)) win_reply <= WR_ONE;
      else win_reply <= WR_ZERO;
    end
  end

  always_comb begin
    win.ack = win_pending;
    win.err = win_err;
    unique case (win_reply)
      WR_RAM:  win.rdata = win_imag ? ram_rdata.im : ram_rdata.re;
      WR_ONE:  win.rdata = win_imag ? FLOAT_ZERO : FLOAT_ONE;
      WR_PAIRING: win.rdata = win_pairing_word;
      default: win.rdata = '0;
    endcase
  end

endmodule
