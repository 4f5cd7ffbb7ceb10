// Stream player for the testbench, loaded and read by Python in blocks of cycles.
module hdp_tb_loop
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned WATCH_W = 1,
    parameter int unsigned BLOCK = 32,
    parameter int unsigned RING_BLOCKS = 8,
    parameter int unsigned NOISE_WORDS = 64
) (
    input logic clk,

    // design outputs
    input logic [NUM_CHANNELS*2*SAMPLE_W-1:0] tx_out_data,
    input logic [              CHANNEL_W-1:0] orx_sel,
    input logic                               orx_en,
    input logic [                WATCH_W-1:0] watch,

    // streams into the design
    output logic                               drive,
    output logic                               reset_drive,
    output logic                               observe,
    output logic                               rst_n,
    output logic [NUM_CHANNELS*2*SAMPLE_W-1:0] tx_tdata,
    output logic [           NUM_CHANNELS-1:0] tx_tvalid,
    output logic [           NUM_CHANNELS-1:0] tdd_tx_on,
    output logic [                2*OBS_W-1:0] obs_tdata,
    output logic [              CHANNEL_W-1:0] obs_tdest,
    output logic                               obs_tvalid
);

  localparam int unsigned LANES_W = NUM_CHANNELS * 2 * SAMPLE_W;
  localparam int unsigned OBS_WORD_W = 2 * OBS_W;
  localparam int unsigned SENT_W = 1 + CHANNEL_W + OBS_WORD_W;
  // per cycle: {rst_n, tag, tag_on, gap, tdd, valid}
  localparam int unsigned CONTROL_W = 2 * NUM_CHANNELS + 3 + CHANNEL_W;
  localparam int unsigned RING = BLOCK * RING_BLOCKS;

  // LOADED BY THE TESTBENCH
  // Nothing here is driven by the design. Python writes these variables directly.
  logic                                     run = 1'b0;
  logic [                             31:0] generation = '0;  // a new value starts a new run
  logic [                             31:0] start_cycle = '0;
  logic [                             31:0] start_quiet = '0;
  logic [                    CHANNEL_W-1:0] start_position = '0;
  logic                                     start_enabled = 1'b0;
  logic [                             31:0] settle = '0;
  logic [                BLOCK*LANES_W-1:0] data_even = '0;
  logic [                BLOCK*LANES_W-1:0] data_odd = '0;
  logic [              BLOCK*CONTROL_W-1:0] control_even = '0;
  logic [              BLOCK*CONTROL_W-1:0] control_odd = '0;
  logic [NUM_CHANNELS*BLOCK*OBS_WORD_W-1:0] obs_load_data = '0;
  logic [                             31:0] obs_load_block = '0;
  logic [                             31:0] obs_load = '0;
  logic                                     obs_clear = 1'b0;
  logic [       NOISE_WORDS*OBS_WORD_W-1:0] noise = '0;

  initial drive = 1'b0;
  initial reset_drive = 1'b0;
  initial observe = 1'b0;

  // RECORDS
  logic running = 1'b0;
  logic [31:0] playing = '0;  // generation of the run being played
  logic [31:0] cycle = '0;
  logic [31:0] blocks = '0;
  logic [31:0] noise_read = '0;
  logic [BLOCK*LANES_W-1:0] tx_record = '0;
  logic [BLOCK*SENT_W-1:0] sent_record = '0;
  logic [31:0] watched = '0;
  logic [31:0] watching = '0;  // generation of the watched run
  logic [BLOCK*WATCH_W-1:0] watch_even = '0;
  logic [BLOCK*WATCH_W-1:0] watch_odd = '0;

  // SWITCH STATE
  logic [31:0] quiet = '0;
  logic [CHANNEL_W-1:0] position = '0;
  logic enabled = 1'b0;

  logic [OBS_WORD_W-1:0] obs_ring[NUM_CHANNELS][RING];

  // A fresh loop clears the ring, because its first observation words come before any transmit
  // sample has reached the PA.
  always @(obs_load) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (obs_clear) begin
        for (int slot = 0; slot < RING; slot++) begin
          obs_ring[ch][slot] = '0;
        end
      end else begin
        for (int n = 0; n < BLOCK; n++) begin
          obs_ring[ch][(obs_load_block%RING_BLOCKS)*BLOCK+n] =
              obs_load_data[(ch*BLOCK+n)*OBS_WORD_W+:OBS_WORD_W];
        end
      end
    end
  end

  // ONE CYCLE OF THE LOOP
  // Unknown bits of the design outputs are taken as zero.
  logic        [CHANNEL_W-1:0] sel;
  logic                        en;
  logic                        settling;
  int unsigned                 entry;
  logic        [CONTROL_W-1:0] control_word;

  always @(negedge clk) begin
    if (!run) begin
      running = 1'b0;
    end else begin
      if (!running || playing != generation) begin
        running = 1'b1;
        playing = generation;
        drive = 1'b1;
        cycle = start_cycle;
        quiet = start_quiet;
        position = start_position;
        enabled = start_enabled;
        noise_read = '0;
      end

      entry = cycle % BLOCK;
      if ((cycle / BLOCK) % 2 == 0) begin
        tx_tdata = data_even[entry*LANES_W+:LANES_W];
        control_word = control_even[entry*CONTROL_W+:CONTROL_W];
      end else begin
        tx_tdata = data_odd[entry*LANES_W+:LANES_W];
        control_word = control_odd[entry*CONTROL_W+:CONTROL_W];
      end
      tx_tvalid = control_word[0+:NUM_CHANNELS];
      tdd_tx_on = control_word[NUM_CHANNELS+:NUM_CHANNELS];
      rst_n = control_word[CONTROL_W-1];

      for (int b = 0; b < CHANNEL_W; b++) begin
        sel[b] = orx_sel[b] === 1'b1;
      end
      en = orx_en === 1'b1;
      if (en && (!enabled || sel != position)) begin
        quiet = settle;
      end
      position = sel;
      enabled  = en;
      settling = quiet != 0;
      if (settling) begin
        quiet = quiet - 1;
      end

      obs_tvalid = en && !control_word[2*NUM_CHANNELS];
      obs_tdest  = control_word[2*NUM_CHANNELS+1] ? control_word[2*NUM_CHANNELS+2+:CHANNEL_W] : sel;
      if (!en) begin
        obs_tdata = '0;
      end else if (settling) begin
        obs_tdata  = noise[(noise_read%NOISE_WORDS)*OBS_WORD_W+:OBS_WORD_W];
        noise_read = noise_read + 1;
      end else if (sel < NUM_CHANNELS) begin
        obs_tdata = obs_ring[sel][cycle%RING];
      end else begin
        obs_tdata = '0;
        $error("hdp_tb_loop: observation switch on channel %0d of a %0d-channel build", sel,
               NUM_CHANNELS);
      end

      tx_record[entry*LANES_W+:LANES_W] = tx_out_data;
      sent_record[entry*SENT_W+:SENT_W] = {obs_tvalid, obs_tdest, obs_tdata};
      cycle = cycle + 1;
      if (cycle % BLOCK == 0) begin
        blocks = blocks + 1;
      end
    end
  end

  // WATCHED OUTPUTS
  // A cycle is recorded at the rising edge that ends it, before the design updates, so the record
  // holds what a read in the read-only phase after the falling edge would have seen.
  always @(posedge clk) begin
    if (running && watching != playing) begin
      watching = playing;
      watched  = start_cycle;
    end
    if (running && watched != cycle) begin
      if ((watched / BLOCK) % 2 == 0) begin
        watch_even[(watched%BLOCK)*WATCH_W+:WATCH_W] = watch;
      end else begin
        watch_odd[(watched%BLOCK)*WATCH_W+:WATCH_W] = watch;
      end
      watched = watched + 1;
    end
  end

endmodule
