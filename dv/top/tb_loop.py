from collections import deque

import cocotb
import numpy as np
from cocotb.simtime import convert, get_sim_time
from cocotb.triggers import FallingEdge, ReadWrite, ValueChange

from model import align, control, lms, pa, signals
from model.build import LAT_CFR, LAT_EGRESS, LAT_INGRESS, LAT_LUT, LAT_MPOLY, LAT_PROT
from tb_sample import clock_period_ps, keep_source, stream_player

LAT_TAP = LAT_INGRESS + LAT_CFR  # input to the reference tap
LAT_TAP_TO_OUT = LAT_LUT + LAT_MPOLY + LAT_PROT + LAT_EGRESS  # reference tap to tx_out
BLOCK = 32
TB_DELAY = 160  # tx_out to the observation input, at least BLOCK
LOOP_DELAY = LAT_TAP_TO_OUT + TB_DELAY + pa.FractionalDelay.CENTRE
LAT_PORT = LAT_TAP + LAT_TAP_TO_OUT  # s_axis_tx to tx_out

# Sizes of the loop player in the testbench top
CHANNEL_W = 3
OBS_WORD_W = 2 * pa.OBS_W
OBS_MASK = (1 << OBS_WORD_W) - 1
NOISE_WORDS = 128
RING_BLOCKS = 8


def as_int(handle):
    """Integer value of a signal, with unknown bits read as zero."""
    text = str(handle.value).upper()
    if "X" in text or "Z" in text or "U" in text:
        text = "".join(bit if bit in "01" else "0" for bit in text)
    return int(text, 2)


class Source:
    """Per-channel transmit samples, repeated cyclically, with valid and TDD patterns."""

    def __init__(self, channels, samples):
        self.channels = channels
        self.length = samples
        self.i = np.zeros((samples, channels), dtype=np.int64)
        self.q = np.zeros((samples, channels), dtype=np.int64)
        self.valid = np.ones((samples, channels), dtype=np.int64)
        self.tdd = np.ones((samples, channels), dtype=np.int64)
        self.x = np.zeros((samples, channels), dtype=complex)

    def set_channel(self, channel, x):
        i, q = signals.to_fixed(x[:self.length])
        self.i[:, channel] = i
        self.q[:, channel] = q
        self.x[:, channel] = signals.from_fixed(i, q)

    def words(self):
        lanes = (self.q.astype(np.int64) & 0xFFFF) << 16 | (self.i.astype(np.int64) & 0xFFFF)
        packed = np.ascontiguousarray(lanes.astype("<u4"))
        data = [int.from_bytes(row.tobytes(), "little") for row in packed]
        shifts = np.arange(self.channels)
        valid = (self.valid.astype(np.int64) << shifts).sum(axis=1).tolist()
        tdd = (self.tdd.astype(np.int64) << shifts).sum(axis=1).tolist()
        return data, valid, tdd


class CycleRecord(list):
    """Per-cycle record that brings itself up to the current cycle before it is read."""

    def __init__(self, sync):
        super().__init__()
        self._sync = sync

    def __getitem__(self, index):
        if not (isinstance(index, int) and 0 <= index < list.__len__(self)):
            self._sync()
        return list.__getitem__(self, index)

    def __len__(self):
        self._sync()
        return list.__len__(self)

    def __iter__(self):
        self._sync()
        return list.__iter__(self)


class CycleOverrides(dict):
    """Values by loop cycle that tell the loop of every change, so that a cycle already loaded into the
    player is loaded again."""

    def __init__(self, changed, *args):
        super().__init__(*args)
        self._changed = changed

    def __setitem__(self, cycle, value):
        super().__setitem__(cycle, value)
        self._changed(cycle)

    def __delitem__(self, cycle):
        super().__delitem__(cycle)
        self._changed(cycle)

    def pop(self, cycle, *default):
        value = super().pop(cycle, *default)
        self._changed(cycle)
        return value

    def popitem(self):
        item = super().popitem()
        self._changed(item[0])
        return item

    def setdefault(self, cycle, value=None):
        value = super().setdefault(cycle, value)
        self._changed(cycle)
        return value

    def update(self, *args, **kwargs):
        super().update(*args, **kwargs)
        self._changed(None)

    def clear(self):
        super().clear()
        self._changed(None)

    def __ior__(self, other):
        self.update(other)
        return self

    def __reduce__(self):
        return dict, (dict(self),)


class CycleSet(set):
    """Loop cycles that tell the loop of every change, as CycleOverrides does."""

    def __init__(self, changed, *args):
        super().__init__(*args)
        self._changed = changed

    def add(self, cycle):
        super().add(cycle)
        self._changed(cycle)

    def discard(self, cycle):
        super().discard(cycle)
        self._changed(cycle)

    def remove(self, cycle):
        super().remove(cycle)
        self._changed(cycle)

    def pop(self):
        cycle = super().pop()
        self._changed(cycle)
        return cycle

    def clear(self):
        super().clear()
        self._changed(None)

    def update(self, *others):
        super().update(*others)
        self._changed(None)

    def difference_update(self, *others):
        super().difference_update(*others)
        self._changed(None)

    def intersection_update(self, *others):
        super().intersection_update(*others)
        self._changed(None)

    def symmetric_difference_update(self, other):
        super().symmetric_difference_update(other)
        self._changed(None)

    def __ior__(self, other):
        self.update(other)
        return self

    def __iand__(self, other):
        self.intersection_update(other)
        return self

    def __isub__(self, other):
        self.difference_update(other)
        return self

    def __ixor__(self, other):
        self.symmetric_difference_update(other)
        return self

    def __reduce__(self):
        return set, (set(self),)


def obs_load_word(words):
    """The ADC words of every channel, one block each, packed as the player's obs_load_data."""
    packed = np.concatenate(words).astype(np.uint64)
    # Two 28-bit words fill exactly seven bytes
    pairs = packed[0::2] | packed[1::2] << np.uint64(OBS_WORD_W)
    return int.from_bytes(pairs.astype("<u8").view(np.uint8).reshape(-1, 8)[:, :7].tobytes(), "little")


def wide_built(dut):
    """True when the observation input carries two samples per beat."""
    try:
        return len(dut.s_axis_obs_tdata) > OBS_WORD_W
    except (AttributeError, TypeError):
        return False


def pair_words(words):
    """ADC words of a combined sequence as one word per beat, the earlier sample in the low half."""
    words = np.asarray(words, dtype=np.uint64)
    return words[0::2] | words[1::2] << np.uint64(OBS_WORD_W)


def interleave(even, odd):
    combined = np.empty(2 * len(even), dtype=complex)
    combined[0::2] = even
    combined[1::2] = odd
    return combined


def known_bits(value):
    """Integer value of a simulator value, with unknown bits read as zero."""
    text = str(value)
    # int() takes a leading sign, so a value that starts with the don't-care bit goes the long way
    if text[:1] != "-":
        try:
            return int(text, 2)
        except ValueError:
            pass
    text = "".join(bit if bit in "01" else "0" for bit in text)
    return int(text, 2)


class Loop:
    """Closed loop tx_out -> PA -> RF switch -> ADC -> s_axis_obs, plus the transmit source.

    Everything is driven and sampled at the falling edge, so cycle k of the records is the cycle that
    ends with rising edge k of the clock after the loop started.

    The testbench top (hdp_tb_loop) plays the streams and records the outputs cycle by cycle. Python
    wakes once per block: it reads the block's records, runs the PA on them and loads the observation
    words TB_DELAY cycles ahead, and loads the transmit inputs and overrides of the next block."""

    def __init__(self, bench, source, drive, fraction=0.0, gain=1.0, settle=96, taps=pa.MEMORY_TAPS,
                 adc_scale=0.7):
        self.bench = bench
        self.dut = bench.dut
        self.channels = bench.channels
        self.source = source
        self._words, self._valid_words, self._tdd_words = source.words()
        self.paths = [pa.ObservationPath(drive, fraction, adc_scale, taps, gain) for _ in range(self.channels)]
        self.switch = pa.Switch(settle)
        self.wide = wide_built(self.dut)
        self.pairs = max(1, self.channels // 2)
        self.obs_port_w = (2 if self.wide else 1) * OBS_WORD_W
        self.wide_paths = {}  # pair -> path of the pair run as one transmitter on its combined sequence
        self.wide_out = {}
        self.tx_raw = CycleRecord(self._sync)
        self.pa_out = [[] for _ in range(self.channels)]
        self.processed = 0
        self.obs_sent = CycleRecord(self._sync)  # (valid, tdest, data) per cycle
        self._gaps = CycleSet(self._changed)
        self._wrong_tags = CycleOverrides(self._changed)
        self._tdd_override = CycleOverrides(self._changed)
        self._input_offset = 0
        self.task = None

        # Player state
        self._player = None
        self._start_cycle = 0
        self._first_edge = None
        self._recorded = 0
        self._synced_at = None
        self._loaded_block = None
        self._obs_loads = 0
        self._noise = []  # switch noise words from the player's noise_read count on
        self._switch_state = (0, 0, 0, 0)  # quiet, position, enabled, wide

        # Cycle-by-cycle state, without the player
        self._by_cycle = False
        self._obs_ready = [deque() for _ in range(self.channels)]
        self._obs_base = [0] * self.channels
        self._handovers = []  # (start or stop, simulation time, loop cycle)
        self._obs_words = [[] for _ in range(self.channels)]
        self._obs_blocks = {}  # observation words by block, as the player's ring holds them
        self._wide_ready = [deque() for _ in range(self.pairs)]
        self._wide_base = [0] * self.pairs
        self._wide_blocks = {}
        keep_source(self)

    def add_wide_pair(self, pair, drive, fraction=0.0, gain=1.0, taps=pa.MEMORY_TAPS, adc_scale=0.7):
        """Gives pair k a PA of its own, fed with lane 2k's and lane 2k+1's tx_out interleaved, whose ADC
        words the receiver delivers two per beat while orx_wide is high. The lanes' own PAs keep running
        for the narrow captures."""
        assert self.wide and 0 <= pair < self.pairs and self.task is None
        self.wide_paths[pair] = pa.ObservationPath(drive, fraction, adc_scale, taps, gain)
        self.wide_out[pair] = []
        return self.wide_paths[pair]

    # STIMULUS
    # Whatever the player has already loaded is loaded again when the stimulus changes.

    def _changed(self, cycle):
        if self.task is None or self._loaded_block is None:
            return
        if cycle is None or cycle // BLOCK == self._loaded_block:
            self._load_inputs(self._loaded_block)

    @property
    def words(self):
        return self._words

    @words.setter
    def words(self, words):
        self._words = words
        self._changed(None)

    @property
    def valid_words(self):
        return self._valid_words

    @valid_words.setter
    def valid_words(self, words):
        self._valid_words = words
        self._changed(None)

    @property
    def tdd_words(self):
        return self._tdd_words

    @tdd_words.setter
    def tdd_words(self, words):
        self._tdd_words = words
        self._changed(None)

    @property
    def input_offset(self):
        return self._input_offset

    @input_offset.setter
    def input_offset(self, offset):
        self._input_offset = offset
        self._changed(None)

    @property
    def tdd_override(self):
        return self._tdd_override

    @tdd_override.setter
    def tdd_override(self, overrides):
        self._tdd_override = CycleOverrides(self._changed, overrides)
        self._changed(None)

    @property
    def wrong_tags(self):
        return self._wrong_tags

    @wrong_tags.setter
    def wrong_tags(self, tags):
        self._wrong_tags = CycleOverrides(self._changed, tags)
        self._changed(None)

    @property
    def gaps(self):
        return self._gaps

    @gaps.setter
    def gaps(self, cycles):
        self._gaps = CycleSet(self._changed, cycles)
        self._changed(None)

    # RUN

    @property
    def cycle(self):
        """Falling edges since the start, the one of this time step included."""
        if self.task is None or self._first_edge is None:
            return self._start_cycle
        return self._start_cycle + (get_sim_time() - self._first_edge) // self._period + 1

    def start(self):
        self._handovers.append(("start", get_sim_time(), self.cycle))
        if not stream_player(self.dut):
            self._by_cycle = True
            self.task = cocotb.start_soon(self._run_by_cycle())
            return
        player = self.dut.loop
        self._player = player
        player.play_observe.value = 1
        player.play_reset.value = 0
        player.start_cycle.value = self._start_cycle
        quiet, position, enabled, wide = self._switch_state
        player.start_quiet.value, player.start_position.value, player.start_enabled.value = quiet, position, enabled
        if self.wide:
            player.start_wide.value = wide
        player.start_noise.value = 0
        player.settle.value = self.switch.settle
        self._fill_noise(0, force=True)
        self._obs_loads = int(player.obs_load.value)
        self._load_inputs(self._start_cycle // BLOCK)
        player.generation.value = int(player.generation.value) + 1
        player.run.value = 1
        self._period = convert(clock_period_ps(), "ps", to="step")
        self._first_edge = None
        self._synced_at = None
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        """Stops the loop and leaves the ports at the values of its last cycle.

        A stop in the time step of a falling edge counts that edge as played, as the cycle property
        does. Python writes land after the player has played the edge, so where the player has not
        played it yet when the stop is made, its cycle is completed here from the same inputs."""
        if self.task is None:
            return
        self.task.cancel()
        if self._by_cycle:
            self.task = None
            self._handovers.append(("stop", get_sim_time(), self.cycle))
            return
        player = self._player
        dut = self.dut
        if self._first_edge is not None:
            target = self.cycle
            self._sync(force=True)
            if self._recorded == target - 1:
                ports = self._finish_cycle(target - 1)
            elif self._recorded == target:
                ports = (known_bits(player.tx_tdata.value), known_bits(player.tx_tvalid.value),
                         known_bits(player.tdd_tx_on.value), known_bits(player.obs_tdata.value),
                         known_bits(player.obs_tdest.value), known_bits(player.obs_tvalid.value))
                self._switch_state = (int(player.quiet.value), int(player.position.value),
                                      int(player.enabled.value), int(player.wide_position.value) if self.wide else 0)
                self._noise = self._noise[int(player.noise_read.value):]
            else:
                raise RuntimeError(f"loop player at cycle {self._recorded} when stopped in cycle {target}")
            self._start_cycle = self._recorded
            while self._recorded - self.processed >= BLOCK:
                self._process()

            # The inputs keep the values of the last cycle, as they would if the loop drove the ports itself
            (dut.s_axis_tx_tdata.value, dut.s_axis_tx_tvalid.value, dut.tdd_tx_on.value, dut.s_axis_obs_tdata.value,
             dut.s_axis_obs_tdest.value, dut.s_axis_obs_tvalid.value) = ports
        player.run.value = 0
        self.task = None
        self._loaded_block = None
        self._handovers.append(("stop", get_sim_time(), self.cycle))

    def _finish_cycle(self, cycle):
        """Records a cycle that the player plays in this time step, after this call, and returns the
        port values it drives, computed as the player does."""
        player = self.dut.loop
        channels = self.channels
        mask = (1 << channels) - 1
        row = (cycle - self._input_offset) % self.source.length
        tx = self._words[row]
        valid = self._valid_words[row] & mask
        tdd = self._tdd_override.get(cycle, self._tdd_words[row]) & mask

        sel = known_bits(self.dut.orx_sel.value) & (1 << CHANNEL_W) - 1
        enabled = known_bits(self.dut.orx_en.value) == 1
        quiet, position, was_enabled = int(player.quiet.value), int(player.position.value), int(player.enabled.value)
        wide = self.wide and known_bits(self.dut.orx_wide.value) == 1
        was_wide = self.wide and int(player.wide_position.value) == 1
        noise_read = int(player.noise_read.value)
        if enabled and (not was_enabled or sel != position or wide != was_wide):
            quiet = self.switch.settle
        settling = quiet != 0
        if settling:
            quiet -= 1
        obs_valid = int(enabled and cycle not in self._gaps)
        tag = self._wrong_tags.get(cycle)
        tdest = sel if tag is None else tag & (1 << CHANNEL_W) - 1
        data = 0
        if enabled and settling and wide:
            data = self._noise[noise_read] | self._noise[noise_read + 1] << OBS_WORD_W
            noise_read += 2
        elif enabled and settling:
            data = self._noise[noise_read]
            noise_read += 1
        elif enabled and wide and sel < 2 * self.pairs:
            data = self._wide_blocks.get(cycle // BLOCK, {}).get(sel >> 1, [0] * BLOCK)[cycle % BLOCK]
        elif enabled and not wide and sel < channels:
            data = self._obs_blocks.get(cycle // BLOCK, {}).get(sel, [0] * BLOCK)[cycle % BLOCK]

        list.append(self.tx_raw, known_bits(self.dut.tx_out_data.value))
        list.append(self.obs_sent, (obs_valid, tdest, data))
        self._recorded = cycle + 1
        self._switch_state = (quiet, sel, int(enabled), int(wide))
        self._noise = self._noise[noise_read:]
        return tx, valid, tdd, data, tdest, obs_valid

    def set_pa(self, channel, drive=None, taps=None):
        path = self.paths[channel]
        if drive is not None:
            path.pa.drive = drive
        if taps is not None:
            path.pa.taps = np.asarray(taps, dtype=complex)

    def input_index(self, cycle):
        """Source row presented in a loop cycle."""
        return (cycle - self.input_offset) % self.source.length

    async def _run(self):
        player = self._player
        await FallingEdge(self.dut.clk)
        self._first_edge = get_sim_time()
        while True:
            # The records are read once every write of the edge has landed
            await ValueChange(player.blocks)
            await ReadWrite()
            self._sync(force=True)
            if self._recorded % BLOCK:
                raise RuntimeError(f"loop player ended a block at cycle {self._recorded}")
            while self._recorded - self.processed >= BLOCK:
                self._process()
            self._load_inputs(self._recorded // BLOCK)
            self._fill_noise(int(player.noise_read.value))

    async def _run_by_cycle(self):
        """Drives and samples the ports from Python in every cycle, as the bench did before the player."""
        dut = self.dut
        length = self.source.length
        while True:
            await FallingEdge(dut.clk)
            k = self._start_cycle
            row = (k - self._input_offset) % length
            dut.s_axis_tx_tdata.value = self._words[row]
            dut.s_axis_tx_tvalid.value = self._valid_words[row]
            dut.tdd_tx_on.value = self._tdd_override.get(k, self._tdd_words[row])

            list.append(self.tx_raw, as_int(dut.tx_out_data))
            sel = as_int(dut.orx_sel)
            enabled = bool(as_int(dut.orx_en))
            wide = self.wide and as_int(dut.orx_wide) == 1
            if list.__len__(self.tx_raw) - self.processed >= BLOCK:
                self._process()

            # A change of rate is a switch as a change of position is
            settling = self.switch.step((sel, wide), enabled)
            valid = int(enabled and k not in self._gaps)
            tdest = self._wrong_tags.get(k, sel)
            if not enabled:
                data = 0
            elif settling and wide:
                data = self.switch.noise()
                data |= self.switch.noise() << OBS_WORD_W
            elif settling:
                data = self.switch.noise()
            elif wide:
                data = self._wide_word(sel >> 1, k) if sel < 2 * self.pairs else 0
            elif sel < self.channels:
                data = self._obs_word(sel, k)
            else:
                data = 0
            dut.s_axis_obs_tvalid.value = valid
            dut.s_axis_obs_tdest.value = tdest
            dut.s_axis_obs_tdata.value = data
            list.append(self.obs_sent, (valid, tdest, data))
            self._start_cycle += 1

    def _obs_word(self, channel, cycle):
        """ADC word that reaches the observation input in a loop cycle, without the player."""
        index = cycle - TB_DELAY - self._obs_base[channel]
        queue = self._obs_ready[channel]
        while index > 0 and len(queue) > 1:
            queue.popleft()
            self._obs_base[channel] += 1
            index -= 1
        if index < 0 or not queue:
            return 0
        return queue[0]

    def _wide_word(self, pair, cycle):
        """Two ADC words of a pair that reach the observation input in a loop cycle, without the player."""
        index = cycle - TB_DELAY - self._wide_base[pair]
        queue = self._wide_ready[pair]
        while index > 0 and len(queue) > 1:
            queue.popleft()
            self._wide_base[pair] += 1
            index -= 1
        if index < 0 or not queue:
            return 0
        return queue[0]

    def _load_inputs(self, block):
        """Transmit words, valid and TDD flags, observation gaps and wrong tags of one block."""
        channels = self.channels
        mask = (1 << channels) - 1
        lanes_width = 32 * channels
        control_width = 2 * channels + 3 + CHANNEL_W
        words, valid_words, tdd_words = self._words, self._valid_words, self._tdd_words
        tdd_override, gaps, wrong_tags = self._tdd_override, self._gaps, self._wrong_tags
        length = self.source.length
        first = block * BLOCK
        rows = [(k - self._input_offset) % length for k in range(first, first + BLOCK)]
        control = 0
        for n, row in enumerate(rows):
            k = first + n
            word = valid_words[row] & mask | (tdd_override.get(k, tdd_words[row]) & mask) << channels
            if k in gaps:
                word |= 1 << (2 * channels)
            tag = wrong_tags.get(k)
            if tag is not None:
                word |= 1 << (2 * channels + 1) | (tag & (1 << CHANNEL_W) - 1) << (2 * channels + 2)
            control |= word << (n * control_width)

        # A word wider than its lanes overlaps the next cycle's, as it does when the words are shifted in
        try:
            data = int.from_bytes(b"".join([words[row].to_bytes(lanes_width // 8, "little") for row in rows]),
                                  "little")
        except (AttributeError, OverflowError):
            data = 0
            for n, row in enumerate(rows):
                data |= words[row] << (n * lanes_width)
        player = self._player
        if block % 2:
            player.data_odd.value = data
            player.control_odd.value = control
        else:
            player.data_even.value = data
            player.control_even.value = control
        self._loaded_block = block

    def _fill_noise(self, used, force=False):
        """Keeps NOISE_WORDS switch noise words ahead of the player."""
        if len(self._noise) >= used + NOISE_WORDS and not force:
            return
        while len(self._noise) < used + NOISE_WORDS:
            self._noise.append(self.switch.noise())
        ring = [0] * NOISE_WORDS
        for index in range(used, used + NOISE_WORDS):
            ring[index % NOISE_WORDS] = self._noise[index]
        self._player.noise.value = sum(word << (n * OBS_WORD_W) for n, word in enumerate(ring))

    def _sync(self, force=False):
        """Appends the cycles that the player has recorded since the last call."""
        if self.task is None or self._first_edge is None:
            return
        now = get_sim_time()
        if now == self._synced_at and not force:
            return
        self._synced_at = now
        player = self._player
        played = int(player.cycle.value)
        if played <= self._recorded:
            return
        if played - self._recorded > BLOCK:
            raise RuntimeError(f"loop records lost: {played - self._recorded} cycles since the last block")
        # The transmit record holds whole bytes per cycle and the sent record one 32-bit word, or one
        # 64-bit word where the observation input is two samples wide
        lanes_bytes = 4 * self.channels
        tx = known_bits(player.tx_record.value).to_bytes(BLOCK * lanes_bytes, "little")
        sent_bytes = 8 if self.wide else 4
        sent = np.frombuffer(known_bits(player.sent_record.value).to_bytes(sent_bytes * BLOCK, "little"),
                             dtype=f"<u{sent_bytes}")
        entries = [k % BLOCK for k in range(self._recorded, played)]
        list.extend(self.tx_raw, [int.from_bytes(tx[e * lanes_bytes:(e + 1) * lanes_bytes], "little") for e in entries])
        words = sent[entries].astype(np.uint64)
        port = np.uint64(self.obs_port_w)
        list.extend(self.obs_sent, zip((words >> (port + np.uint64(CHANNEL_W)) & np.uint64(1)).tolist(),
                                       (words >> port & np.uint64((1 << CHANNEL_W) - 1)).tolist(),
                                       (words & np.uint64((1 << self.obs_port_w) - 1)).tolist()))
        self._recorded = played

    def _process(self):
        """The PA and ADC of every channel on the next block, loaded TB_DELAY cycles after it."""
        rows = list.__getitem__(self.tx_raw, slice(self.processed, self.processed + BLOCK))
        channels = self.channels
        raw = b"".join(word.to_bytes(4 * channels, "little") for word in rows)
        parts = np.frombuffer(raw, dtype="<i2").reshape(len(rows), channels, 2)
        lanes = np.empty((len(rows), channels), dtype=complex)
        lanes.real = parts[:, :, 0] / 32768.0
        lanes.imag = parts[:, :, 1] / 32768.0
        streamed = pa.stream_paths(self.paths, lanes)
        for c, (words, y) in enumerate(streamed):
            self.pa_out[c].extend(y)
            if self._by_cycle:
                self._obs_ready[c].extend(int(w) for w in words)
        beats = {}
        for pair, path in self.wide_paths.items():
            words, y = path.stream(interleave(lanes[:, 2 * pair], lanes[:, 2 * pair + 1]))
            self.wide_out[pair].extend(y)
            beats[pair] = pair_words(words)
            if self._by_cycle:
                self._wide_ready[pair].extend(int(w) for w in beats[pair])
        if self._by_cycle:
            self.processed += len(rows)
            return
        self._obs_words = [words for words, _ in streamed]
        data = obs_load_word([words for words, _ in streamed])
        player = self._player
        block = (self.processed + TB_DELAY) // BLOCK
        self._obs_blocks[block] = {c: self._obs_words[c].tolist() for c in range(self.channels)}
        self._obs_blocks.pop(block - RING_BLOCKS, None)
        if beats:
            self._wide_blocks[block] = {pair: words.tolist() for pair, words in beats.items()}
            self._wide_blocks.pop(block - RING_BLOCKS, None)
            packed = np.zeros(self.pairs * BLOCK, dtype="<u8")
            for pair, words in beats.items():
                packed[pair * BLOCK:(pair + 1) * BLOCK] = words
            player.wide_load_data.value = int.from_bytes(packed.view(np.uint8).reshape(-1, 8)[:, :7].tobytes(),
                                                         "little")
        player.obs_load_block.value = block
        player.obs_load_data.value = data
        self._obs_loads += 1
        player.obs_load.value = self._obs_loads
        self.processed += len(rows)

    # RECORDS

    def record(self):
        """Everything the loop has recorded, for the comparison of the player with the cycle-by-cycle run.

        A loop still running when the simulation ends lacks the cycles of its last block that were not
        read yet."""
        return {"kind": "loop", "handovers": list(self._handovers), "tx_out": list.copy(self.tx_raw),
                "obs_sent": list.copy(self.obs_sent), "running": self.task is not None}

    def pa_output(self, channel, first=0, last=None):
        return np.asarray(self.pa_out[channel][first:last])

    def reference_tap(self, channel, cycle):
        """{q, i} word on the reference tap of a channel in a loop cycle, with CFR disabled."""
        k = cycle - LAT_TAP
        if k < 0:
            return 0
        row = (k - self.input_offset) % self.source.length
        if not self.source.valid[row, channel]:
            return 0
        return (int(self.source.q[row, channel]) & 0xFFFF) << 16 | (int(self.source.i[row, channel]) & 0xFFFF)


def qam_loop(bench, samples=16384, rms=0.2, obo_db=2.0, seed=3, **options):
    """Loop with an independent 16-QAM signal on every channel and the PA driven at obo_db."""
    source = Source(bench.channels, samples)
    for c in range(bench.channels):
        source.set_channel(c, signals.qam16(samples, rms, seed=seed + 101 * c, periodic=True))
    drive = pa.obo_drive(source.x[:, 0], obo_db)
    return Loop(bench, source, drive, **options)


async def configure_channels(bench, loop_delay=LOOP_DELAY, settle=128):
    for c in range(bench.channels):
        await bench.write_reg("LOOP_DELAY", loop_delay, c)
        await bench.write_reg("SETTLE", settle, c)


# CAPTURE MEMORIES


def obs_memory_word(packed):
    """ADC word {q[13:0], i[13:0]} as the observation memory holds it, each part sign-extended to 16 bits."""
    i = packed & 0x3FFF
    q = packed >> 14 & 0x3FFF
    i |= 0xC000 if i & 0x2000 else 0
    q |= 0xC000 if q & 0x2000 else 0
    return q << 16 | i


async def read_capture(bench, loop, channel, length, since=0, loop_delay=LOOP_DELAY, checks=24, seed=0):
    """Both capture memories of the channel's last capture as a model.align.CaptureImage.

    The words are rebuilt from the loop records, placed by the first 16 reference words, and a spread of
    words of each memory is read back through the window to confirm them."""
    width = length + control.CAP_MARGIN
    head = [await bench.read(control.WIN_REF + 4 * a) for a in range(16)]
    start = next((c for c in range(loop.cycle - width, since - 1, -1)
                  if all(loop.reference_tap(channel, c + a) == head[a] for a in range(16))), None)
    assert start is not None, f"ch{channel}: reference memory matches no run of the reference tap"
    ref = [loop.reference_tap(channel, start + a) for a in range(width)]
    obs = []
    for a in range(width):
        valid, tdest, data = loop.obs_sent[start + a + loop_delay]
        assert valid and tdest == channel, f"ch{channel}: observation word {a} was not sent to this channel"
        obs.append(obs_memory_word(data))
    rng = np.random.default_rng(seed)
    for a in sorted(rng.choice(width, checks, replace=False).tolist()) + [width - 1]:
        seen = await bench.read(control.WIN_REF + 4 * a)
        assert seen == ref[a], f"ch{channel}: reference word {a} reads {seen:#010x}, loop record {ref[a]:#010x}"
        seen = await bench.read(control.WIN_OBS + 4 * a)
        assert seen == obs[a], f"ch{channel}: observation word {a} reads {seen:#010x}, loop record {obs[a]:#010x}"
    return align.CaptureImage.from_words(ref, obs, length), start


# TDD


def tdd_off(loop, channel, first, count):
    """Holds the channel's TDD flag low for count cycles from loop cycle first."""
    for k in range(first, first + count):
        word = loop.tdd_override.get(k, loop.tdd_words[loop.input_index(k)])
        loop.tdd_override[k] = word & ~(1 << channel)


def output_lane(loop, channel, first, last):
    """tx_out of one channel over loop cycles first .. last - 1, as {q, i} words."""
    return [word >> (32 * channel) & 0xFFFFFFFF for word in loop.tx_raw[first:last]]


# ONE CHANNEL UNDER FIRMWARE CONTROL


class AdaptingChannel:
    """Commands of one loop channel with the control model alongside.

    The EP that decides a rollback is read from the channel, after it has been checked against the EP that
    the model computes from the capture, because the solver's reciprocal is not specified bit for bit.
    Table and EP mismatches are collected in errors so that a run reports all of them."""

    EP_TOLERANCE = 1e-5  # relative, the solver's reciprocal and Newton steps against an exact quotient

    def __init__(self, bench, loop, model, channel, corr_len=None, min_peak=None, ep_peak=None):
        self.bench = bench
        self.loop = loop
        self.model = model
        self.ch = channel
        self.corr_len = control.GLOBAL["ALIGN_CORR_LEN"].reset if corr_len is None else corr_len
        self.min_peak = control.GLOBAL["ALIGN_MIN_PEAK"].reset if min_peak is None else min_peak
        self.ep_peak = control.GLOBAL["EP_PEAK"].reset if ep_peak is None else ep_peak
        self.aligned = None
        self.capture_start = None
        self.errors = []
        self.lms_cycles = []
        self.last_tdd_gap = None
        self.capture_pushed = 0
        self.log = bench.log

    def _expect(self, cmd, record, expected):
        assert record.status == expected, (f"ch{self.ch} {control.Op(cmd.op).name}: seen "
                                           f"{control.Status(record.status).name}, model {control.Status(expected).name}")

    def _aligns(self, cmd, outcome):
        """Window of the alignment that the command runs on a fresh capture of this channel, or None."""
        model = self.model
        c = model.chan[self.ch]
        if outcome.fault or outcome.align != "ok" or cmd.channel != self.ch or c.state == control.State.FAULT:
            return None
        if cmd.op == control.Op.ALIGN:
            if control.fields_ok(cmd) and model.buffer.valid and model.buffer.channel == self.ch:
                return cmd.arg & 0x7F
            return None
        if cmd.op == control.Op.VERIFY and outcome.capture == "ok":
            verifiable = c.state in (control.State.POLY, control.State.TABLE, control.State.TRACKING)
            if verifiable and c.last_capture is not None and c.last_win is not None:
                return c.last_win
        return None

    async def step(self, cmd, outcome=None, timeout_cycles=400000, next_index=None):
        """One command; ALIGN and VERIFY take their alignment outcome from the model's alignment of the
        capture, and SOLVE, VERIFY and LMS their EP from the channel once it has been checked."""
        if cmd.op in (control.Op.CAPTURE, control.Op.VERIFY):
            self.capture_pushed = self.loop.cycle
        record = await self.bench.run(cmd, timeout_cycles)
        outcome = outcome or control.Outcome()
        win = self._aligns(cmd, outcome)
        if win is not None:
            length = self.model.chan[self.ch].last_capture[0]
            result = await self.observe(length, win)
            if result.status != align.ALIGN_OK:
                outcome.align = "range"
        if cmd.op in (control.Op.SOLVE, control.Op.VERIFY, control.Op.LMS):
            outcome.ep = await self.bench.ep(self.ch)
        if cmd.op == control.Op.LMS and outcome.aligned is None:
            outcome.aligned = self.aligned
        expected = self.model.execute(cmd, outcome, next_index)
        self._expect(cmd, record, expected)
        if self._measured(cmd, outcome, expected):
            self.check_ep(control.Op(cmd.op).name, outcome.ep)
        return record

    def _measured(self, cmd, outcome, status):
        """True when the command measured the EP of the aligned capture the channel last observed."""
        if self.aligned is None or cmd.op not in (control.Op.SOLVE, control.Op.VERIFY, control.Op.LMS):
            return False
        if cmd.op == control.Op.VERIFY and outcome.align != "ok":
            return False
        return status in (control.Status.OK, control.Status.ROLLED_BACK, control.Status.SINGULAR)

    # Capture buffer

    async def observe(self, length=None, win=None):
        """Reads the channel's capture and aligns it with the model, for the EP check and the next LMS."""
        c = self.model.chan[self.ch]
        length = c.last_capture[0] if length is None else length
        win = c.last_win if win is None else win
        image, start = await read_capture(self.bench, self.loop, self.ch, length, self.capture_pushed)
        result = align.align(image, win, self.corr_len, self.min_peak, self.ep_peak)
        self.capture_start = start
        if result.status != align.ALIGN_OK:
            self.aligned = None
            self.log.info(f"ch{self.ch} capture at loop cycle {start}: the model finds ALIGN_RANGE")
            return result
        self.aligned = align.stream(image, result)
        self.log.info(f"ch{self.ch} capture at loop cycle {start}: lag {result.lag}, fraction {result.coarse} "
                      f"then {result.mu}, gain {result.gain}, EP {self.model_ep():.3e}")
        return result

    def model_ep(self):
        return align.error_power(*self.aligned, peak=self.ep_peak)

    def fail(self, message):
        self.log.error(message)
        self.errors.append(message)

    def check_ep(self, label, ep):
        expected = self.model_ep()
        if abs(ep - expected) > self.EP_TOLERANCE * expected:
            self.fail(f"{label}: EP {ep:.6e}, model {expected:.6e}")

    # Rounds

    async def poly_round(self, length, win=64, at=control.At.NOW):
        await self.step(control.capture(self.ch, length, trig_tdd=True))
        await self.step(control.align(self.ch, win))
        await self.step(control.solve(self.ch))
        await self.commit(at)
        return await self.verify()

    async def verify(self):
        return await self.step(control.verify(self.ch))

    async def lms(self, mu_exp, sweeps, label="LMS"):
        """LMS on the capture in the buffer: status, EP, cycles and the staged table against the model."""
        cmd = control.lms(self.ch, mu_exp, sweeps)
        start = self.bench.cycle
        await self.bench.push(cmd)
        while (await self.bench.queue_status())[1] < 1:
            await self.bench.cycles(16)
        cycles = self.bench.cycle - start
        record = await self.bench.pop()
        assert record is not None and record.tag == cmd.tag, f"ch{self.ch} LMS record {record}"
        ep = await self.bench.ep(self.ch)
        outcome = control.Outcome(ep=ep, aligned=self.aligned)
        expected = self.model.execute(cmd, outcome)
        self._expect(cmd, record, expected)
        self.log.info(f"{label}: mu 2^-{mu_exp}, {sweeps} sweeps, {control.Status(expected).name} "
                      f"{cycles} cycles after the push, EP {ep:.3e}")
        if self._measured(cmd, outcome, expected):
            self.check_ep(label, ep)
        if expected == control.Status.OK:
            self.lms_cycles.append(cycles)
            await self.check_tables(label, mu_exp, sweeps)
        return record, cycles

    async def commit(self, at=control.At.NOW, sample=0, next_index=None, tdd_gap=64, cmd=None):
        """COMMIT, or the given COMMIT command; with next_tdd a TDD-off period is placed once the commit is armed."""
        c = self.model.chan[self.ch]
        if cmd is None:
            cmd = control.commit(self.ch, at, sample)
        at = cmd.arg & 3
        if at != control.At.NEXT_TDD or not (c.poly_staged or c.lut_staged):
            return await self.step(cmd, next_index=next_index)
        await self.bench.push(cmd)
        for _ in range(100):
            if (await self.bench.channel_status(self.ch))["armed"]:
                break
            await self.bench.cycles(16)
        else:
            raise AssertionError(f"ch{self.ch}: COMMIT next_tdd never armed")
        gap = self.loop.cycle + 32
        self.hold_tdd_low(gap, tdd_gap)
        self.last_tdd_gap = (gap, gap + tdd_gap)
        record = (await self.bench.collect(1, 20000, poll=16))[0]
        assert record.tag == cmd.tag, f"ch{self.ch} COMMIT record {record}"
        self._expect(cmd, record, self.model.execute(cmd))
        return record

    def hold_tdd_low(self, first, count):
        tdd_off(self.loop, self.ch, first, count)

    async def table_words(self, offset):
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch + offset
        words = [await self.bench.read(base + 4 * w) for w in range(2 * self.model.nodes)]
        return list(zip(words[0::2], words[1::2]))

    async def check_tables(self, label, mu_exp, sweeps):
        seen = {}
        for name, offset, active in (("active", control.COEF_LUT_ACTIVE, True),
                                     ("shadow", control.COEF_LUT_SHADOW, False)):
            expected = self.model.table_copy(self.ch, active)
            seen[name] = await self.table_words(offset)
            if expected == control.UNKNOWN:
                continue
            wrong = [k for k in range(len(seen[name])) if seen[name][k] != tuple(expected[k])]
            if wrong:
                k = wrong[0]
                self.fail(f"{label}: {len(wrong)} of {len(seen[name])} nodes of the {name} table copy differ, "
                          f"first node {k}: {seen[name][k][0]:#010x} {seen[name][k][1]:#010x}, "
                          f"model {expected[k][0]:#010x} {expected[k][1]:#010x}")

        # Once the tables have parted, the step alone is judged from the block's own active table
        if seen["active"] != [tuple(w) for w in self.model.table_copy(self.ch)]:
            samples = lms.lms_samples(*self.aligned, self.model.nodes)
            alone = lms.adapt(samples, seen["active"], mu_exp, sweeps).table
            verdict = "equals" if [tuple(w) for w in alone] == seen["shadow"] else "differs from"
            self.log.info(f"{label}: from the block's active table the model's LMS {verdict} the block's shadow")

    async def check_status(self):
        await self.step(control.status(self.ch))
        seen = await self.bench.read_reg("SNAP_STATUS", self.ch)
        expected = self.model.chan[self.ch].snap_status
        assert seen == expected, (f"ch{self.ch} SNAP_STATUS {control.decode_status(seen)}, "
                                  f"model {control.decode_status(expected)}")
        snap_ep = control.bits_f32(await self.bench.read_reg("SNAP_EP", self.ch))
        assert snap_ep == self.model.chan[self.ch].snap_ep, (f"ch{self.ch} SNAP_EP {snap_ep:.6e}, "
                                                            f"model {self.model.chan[self.ch].snap_ep:.6e}")
        return control.decode_status(seen)

    async def poly_coefs(self):
        count = self.bench.order * self.bench.depth
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch + control.COEF_POLY_ACTIVE
        words = [await self.bench.read(base + 4 * w) for w in range(2 * count)]
        values = [control.bits_f32(w) for w in words]
        return np.array(values[0::2]) + 1j * np.array(values[1::2])


# HELPERS OF THE TABLE TESTS


async def start_loop(bench, settle_cycles=9000):
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await wait_loop(bench, loop, settle_cycles)
    return loop


async def wait_loop(bench, loop, cycle):
    while loop.cycle < cycle:
        await bench.cycles(1 if cycle - loop.cycle < 64 else 64)


def last_window(loop, channel, length):
    """First cycle of the latest window of PA output that the loop has processed in full."""
    return len(loop.pa_out[channel]) - length


async def output_window(bench, loop, channel, first, length):
    """PA output of the tx_out cycles first .. first + length - 1, once the loop has processed all of them.

    The PA output trails the loop cycle by up to TB_DELAY and a block, and a window cut short by even one
    sample loses the last segment of the ACLR estimate."""
    end = first + length
    while len(loop.pa_out[channel]) < end:
        assert loop.cycle <= end + TB_DELAY + 4 * BLOCK, (f"ch{channel}: PA output recorded up to cycle "
                                                          f"{len(loop.pa_out[channel])}, window ends at {end}")
        await bench.cycles(BLOCK)
    return loop.pa_output(channel, first, end)


def input_word(loop, channel, cycle):
    """{q, i} that an identity channel puts on tx_out for the sample presented in a loop cycle."""
    row = loop.input_index(cycle)
    tdd = loop.tdd_override.get(cycle, loop.tdd_words[row]) >> channel & 1
    if not loop.source.valid[row, channel] or not tdd:
        return 0
    return loop.words[row] >> (32 * channel) & 0xFFFFFFFF


def outputs_by_row(loop, channel, first, last):
    """tx_out words of one channel over loop cycles first .. last - 1, keyed by the source row they came from."""
    words = output_lane(loop, channel, first, last)
    return {loop.input_index(k - LAT_PORT): w for k, w in zip(range(first, last), words)}
