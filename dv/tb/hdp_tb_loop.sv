// Stream player for the testbench, loaded and read by Python in blocks of cycles.
module hdp_tb_loop
  import hdp_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned WATCH_W = 1,
    parameter int unsigned BLOCK = 32,
    parameter int unsigned RING_BLOCKS = 8,
    parameter int unsigned NOISE_WORDS = 128,
    parameter int unsigned WIDE = 0
) (
    input logic clk,

    // design outputs
    input logic [NUM_CHANNELS*2*SAMPLE_W-1:0] tx_out_data,
    input logic [              CHANNEL_W-1:0] orx_sel,
    input logic                               orx_en,
    input logic                               orx_wide,
    input logic [                WATCH_W-1:0] watch,

    // streams into the design
    output logic                               drive,
    output logic                               reset_drive,
    output logic                               observe,
    output logic                               rst_n,
    output logic [NUM_CHANNELS*2*SAMPLE_W-1:0] tx_tdata,
    output logic [           NUM_CHANNELS-1:0] tx_tvalid,
    output logic [           NUM_CHANNELS-1:0] tdd_tx_on,
    output logic [       (1+WIDE)*2*OBS_W-1:0] obs_tdata,
    output logic [              CHANNEL_W-1:0] obs_tdest,
    output logic                               obs_tvalid
);

  localparam int unsigned LANES_W = NUM_CHANNELS * 2 * SAMPLE_W;
  localparam int unsigned OBS_WORD_W = 2 * OBS_W;
  localparam int unsigned OBS_PORT_W = (1 + WIDE) * OBS_WORD_W;
  localparam int unsigned PAIR_WORD_W = 2 * OBS_WORD_W;
  localparam int unsigned PAIRS = NUM_CHANNELS > 1 ? NUM_CHANNELS / 2 : 1;
  localparam int unsigned SENT_STRIDE = WIDE != 0 ? 64 : 32;  // {valid, tdest, data} in whole words
  // per cycle: {rst_n, tag, tag_on, gap, tdd, valid}
  localparam int unsigned CONTROL_W = 2 * NUM_CHANNELS + 3 + CHANNEL_W;
  localparam int unsigned RING = BLOCK * RING_BLOCKS;
  localparam int unsigned ENTRY_W = $clog2(BLOCK);
  localparam int unsigned SLOT_W = $clog2(RING_BLOCKS);
  localparam int unsigned NOISE_W = $clog2(NOISE_WORDS);

  // LOADED BY THE TESTBENCH
  // Python writes these variables and nothing in the module does, so the initial values only keep
  // the player idle until the first write.
  logic run = 1'b0;
  logic [31:0] generation = '0;  // a new value starts a new run
  logic play_reset = 1'b0;
  logic play_observe = 1'b0;
  logic [31:0] start_cycle = '0;
  logic [31:0] start_quiet = '0;
  logic [CHANNEL_W-1:0] start_position = '0;
  logic start_enabled = 1'b0;
  logic start_wide = 1'b0;
  logic [31:0] start_noise = '0;
  logic [31:0] settle = '0;
  logic [BLOCK*LANES_W-1:0] data_even = '0;
  logic [BLOCK*LANES_W-1:0] data_odd = '0;
  logic [BLOCK*CONTROL_W-1:0] control_even = '0;
  logic [BLOCK*CONTROL_W-1:0] control_odd = '0;
  logic [NUM_CHANNELS*BLOCK*OBS_WORD_W-1:0] obs_load_data = '0;
  logic [PAIRS*BLOCK*PAIR_WORD_W-1:0] wide_load_data = '0;
  logic [31:0] obs_load_block = '0;
  logic [31:0] obs_load = '0;  // a new value stores obs_load_data
  logic [NOISE_WORDS*OBS_WORD_W-1:0] noise = '0;

  // PLAYER STATE
  // A run loads its position and switch state from the start values, and blocks is cleared while
  // idle, so only the ring's own bookkeeping needs an initial value.
  logic running;
  logic [31:0] playing;  // generation of the run being played
  logic [31:0] cycle;
  logic [31:0] blocks;
  logic [31:0] noise_read;
  logic [31:0] quiet;
  logic [CHANNEL_W-1:0] position;
  logic enabled;
  logic wide_position;
  logic [BLOCK*LANES_W-1:0] tx_record;
  logic [BLOCK*SENT_STRIDE-1:0] sent_record;
  logic [BLOCK*WATCH_W-1:0] watch_even;
  logic [BLOCK*WATCH_W-1:0] watch_odd;

  // The ring holds the observation words of RING_BLOCKS blocks. A slot whose tag is not the block
  // being played gives zero, as the ADC does before the first transmit sample reaches it. The wide
  // ring holds two words per cycle for each pair, from the PA of the pair run as one transmitter.
  logic [31:0] obs_stored = '0;
  logic [OBS_WORD_W-1:0] obs_ring[2**CHANNEL_W][RING];
  logic [PAIR_WORD_W-1:0] wide_ring[2**(CHANNEL_W-1)][RING];
  logic [31:0] ring_block[RING_BLOCKS] = '{default: '1};

  assign drive = run && running && playing == generation;
  assign reset_drive = play_reset;
  assign observe = play_observe;

  // THIS CYCLE
  // A new run takes its position and switch state from the start values. Unknown bits of the
  // design outputs are taken as zero.
  logic                  starting;
  logic [          31:0] now_cycle;
  logic [          31:0] now_quiet;
  logic [ CHANNEL_W-1:0] now_position;
  logic                  now_enabled;
  logic                  now_wide;
  logic [          31:0] now_noise;
  logic [   ENTRY_W-1:0] entry;
  logic [ CONTROL_W-1:0] control_word;
  logic [ CHANNEL_W-1:0] sel;
  logic                  en;
  logic                  wide;
  logic                  deliver_wide;
  logic [          31:0] quiet_next;
  logic                  settling;
  logic [          31:0] noise_next;
  logic [          31:0] block_index;
  logic [    SLOT_W-1:0] ring_slot;
  logic [   LANES_W-1:0] tx_word;
  logic                  obs_valid_word;
  logic [ CHANNEL_W-1:0] obs_dest_word;
  logic [OBS_PORT_W-1:0] obs_data_word;

  always_comb begin
    starting = !running || playing != generation;
    now_cycle = starting ? start_cycle : cycle;
    now_quiet = starting ? start_quiet : quiet;
    now_position = starting ? start_position : position;
    now_enabled = starting ? start_enabled : enabled;
    now_wide = starting ? start_wide : wide_position;
    now_noise = starting ? start_noise : noise_read;

    entry = now_cycle[ENTRY_W-1:0];
    if (now_cycle[ENTRY_W] == 1'b0) begin
      tx_word = data_even[entry*LANES_W+:LANES_W];
      control_word = control_even[entry*CONTROL_W+:CONTROL_W];
    end else begin
      tx_word = data_odd[entry*LANES_W+:LANES_W];
      control_word = control_odd[entry*CONTROL_W+:CONTROL_W];
    end

    for (int b = 0; b < CHANNEL_W; b++) begin
      sel[b] = orx_sel[b] === 1'b1;
    end
    en = orx_en === 1'b1;
    wide = WIDE != 0 && orx_wide === 1'b1;
    deliver_wide = wide && 32'(sel) < 2 * PAIRS;

    // switch settling
    quiet_next = now_quiet;
    if (en && (!now_enabled || sel != now_position || wide != now_wide)) begin
      quiet_next = settle;
    end
    settling = quiet_next != 0;
    if (settling) begin
      quiet_next = quiet_next - 1;
    end

    // observation word
    block_index = now_cycle >> ENTRY_W;
    ring_slot = block_index[SLOT_W-1:0];
    noise_next = now_noise;
    obs_valid_word = en && !control_word[2*NUM_CHANNELS];
    obs_dest_word = sel;
    if (control_word[2*NUM_CHANNELS+1]) begin
      obs_dest_word = control_word[2*NUM_CHANNELS+2+:CHANNEL_W];
    end
    obs_data_word = '0;
    if (en && settling && wide) begin
      // two noise words per beat, the earlier one in the low half
      obs_data_word[0+:OBS_WORD_W] = noise[now_noise[NOISE_W-1:0]*OBS_WORD_W+:OBS_WORD_W];
      obs_data_word[OBS_PORT_W-OBS_WORD_W+:OBS_WORD_W] =
          noise[NOISE_W'(now_noise[NOISE_W-1:0] + 1)*OBS_WORD_W+:OBS_WORD_W];
      noise_next = now_noise + 2;
    end else if (en && settling) begin
      obs_data_word[0+:OBS_WORD_W] = noise[now_noise[NOISE_W-1:0]*OBS_WORD_W+:OBS_WORD_W];
      noise_next = now_noise + 1;
    end else if (en && deliver_wide && ring_block[ring_slot] == block_index) begin
      obs_data_word = OBS_PORT_W'(wide_ring[sel[CHANNEL_W-1:1]][{ring_slot, entry}]);
    end else if (en && !wide && 32'(sel) < NUM_CHANNELS && ring_block[ring_slot] == block_index) begin
      obs_data_word[0+:OBS_WORD_W] = obs_ring[sel][{ring_slot, entry}];
    end
  end

  // PLAY AT THE FALLING EDGE
  always_ff @(negedge clk) begin
    if (!run) begin
      running <= 1'b0;
      blocks  <= '0;
    end else begin
      running <= 1'b1;
      playing <= generation;

      tx_tdata <= tx_word;
      tx_tvalid <= control_word[0+:NUM_CHANNELS];
      tdd_tx_on <= control_word[NUM_CHANNELS+:NUM_CHANNELS];
      rst_n <= control_word[CONTROL_W-1];
      obs_tvalid <= obs_valid_word;
      obs_tdest <= obs_dest_word;
      obs_tdata <= obs_data_word;

      quiet <= quiet_next;
      position <= sel;
      enabled <= en;
      wide_position <= wide;
      noise_read <= noise_next;

      tx_record[entry*LANES_W+:LANES_W] <= tx_out_data;
      sent_record[entry*SENT_STRIDE+:SENT_STRIDE] <= SENT_STRIDE'({
        obs_valid_word, obs_dest_word, obs_data_word
      });
      cycle <= now_cycle + 1;
      if (entry == ENTRY_W'(BLOCK - 1)) begin
        blocks <= blocks + 1;
      end
      assert (!en || 32'(sel) < NUM_CHANNELS)
      else
        $error(
            "hdp_tb_loop: observation switch on channel %0d of a %0d-channel build",
            sel,
            NUM_CHANNELS
        );
    end
  end

  // OBSERVATION RING
  // A block of observation words is stored at the falling edge after Python loads it, well before
  // it is played, because Python loads it more than one block ahead.
  always_ff @(negedge clk) begin
    if (obs_load != obs_stored) begin
      obs_stored <= obs_load;
      ring_block[obs_load_block[SLOT_W-1:0]] <= obs_load_block;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        for (int n = 0; n < BLOCK; n++) begin
          obs_ring[ch][{
            obs_load_block[SLOT_W-1:0], ENTRY_W'(n)
          }] <= obs_load_data[(ch*BLOCK+n)*OBS_WORD_W+:OBS_WORD_W];
        end
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int n = 0; n < BLOCK; n++) begin
          wide_ring[pair][{
            obs_load_block[SLOT_W-1:0], ENTRY_W'(n)
          }] <= wide_load_data[(pair*BLOCK+n)*PAIR_WORD_W+:PAIR_WORD_W];
        end
      end
    end
  end

  // WATCHED OUTPUTS
  // A cycle is recorded at the rising edge that ends it, before the design updates, so the record
  // holds what a read in the read-only phase after the falling edge would have seen.
  logic [31:0] watched;
  logic [ENTRY_W-1:0] watched_entry;

  assign watched = cycle - 1;
  assign watched_entry = watched[ENTRY_W-1:0];

  always_ff @(posedge clk) begin
    if (running) begin
      if (watched[ENTRY_W] == 1'b0) begin
        watch_even[watched_entry*WATCH_W+:WATCH_W] <= watch;
      end else begin
        watch_odd[watched_entry*WATCH_W+:WATCH_W] <= watch;
      end
    end
  end

endmodule
