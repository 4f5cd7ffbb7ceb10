from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import pa, signals

LAT_TAP = 1 + 88  # input to the reference tap
LAT_TAP_TO_OUT = 14 + 17 + 4 + 1  # reference tap to tx_out
BLOCK = 32
TB_DELAY = 160  # tx_out to the observation input, at least BLOCK
LOOP_DELAY = LAT_TAP_TO_OUT + TB_DELAY + pa.FractionalDelay.CENTRE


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
        data = []
        for row in range(self.length):
            word = 0
            for c in range(self.channels):
                word |= ((int(self.q[row, c]) & 0xFFFF) << 16 | (int(self.i[row, c]) & 0xFFFF)) << (32 * c)
            data.append(word)
        valid = [int(sum(int(v) << c for c, v in enumerate(row))) for row in self.valid]
        tdd = [int(sum(int(v) << c for c, v in enumerate(row))) for row in self.tdd]
        return data, valid, tdd


class Loop:
    """Closed loop tx_out -> PA -> RF switch -> ADC -> s_axis_obs, plus the transmit source.

    Everything is driven and sampled at the falling edge, so cycle k of the records is the cycle that
    ends with rising edge k of the clock after the loop started."""

    def __init__(self, bench, source, drive, fraction=0.0, gain=1.0, settle=96, taps=pa.MEMORY_TAPS,
                 adc_scale=0.7):
        self.bench = bench
        self.dut = bench.dut
        self.channels = bench.channels
        self.source = source
        self.words, self.valid_words, self.tdd_words = source.words()
        self.paths = [pa.ObservationPath(drive, fraction, adc_scale, taps, gain) for _ in range(self.channels)]
        self.switch = pa.Switch(settle)
        self.cycle = 0
        self.tx_raw = []
        self.obs_ready = [deque() for _ in range(self.channels)]
        self.obs_base = [0] * self.channels
        self.pa_out = [[] for _ in range(self.channels)]
        self.processed = 0
        self.obs_sent = []  # (valid, tdest, data) per cycle
        self.gaps = set()
        self.wrong_tags = {}
        self.tdd_override = {}
        self.input_offset = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def set_pa(self, channel, drive=None, taps=None):
        path = self.paths[channel]
        if drive is not None:
            path.pa.drive = drive
        if taps is not None:
            path.pa.taps = np.asarray(taps, dtype=complex)

    def input_index(self, cycle):
        """Source row presented in a loop cycle."""
        return (cycle - self.input_offset) % self.source.length

    def _process(self):
        rows = self.tx_raw[self.processed:]
        if not rows:
            return
        lanes = np.zeros((len(rows), self.channels), dtype=complex)
        for n, word in enumerate(rows):
            for c in range(self.channels):
                lane = word >> (32 * c) & 0xFFFFFFFF
                i = lane & 0xFFFF
                q = lane >> 16
                i -= (i >> 15) << 16
                q -= (q >> 15) << 16
                lanes[n, c] = (i + 1j * q) / 32768.0
        for c in range(self.channels):
            words, y = self.paths[c].stream(lanes[:, c])
            self.obs_ready[c].extend(int(w) for w in words)
            self.pa_out[c].extend(y)
        self.processed = len(self.tx_raw)

    def obs_word(self, channel, cycle):
        """ADC word that reaches the observation input in a loop cycle."""
        index = cycle - TB_DELAY - self.obs_base[channel]
        queue = self.obs_ready[channel]
        while index > 0 and len(queue) > 1:
            queue.popleft()
            self.obs_base[channel] += 1
            index -= 1
        if index < 0 or not queue:
            return 0
        return queue[0]

    async def _run(self):
        dut = self.dut
        length = self.source.length
        while True:
            await FallingEdge(dut.clk)
            k = self.cycle
            row = (k - self.input_offset) % length
            dut.s_axis_tx_tdata.value = self.words[row]
            dut.s_axis_tx_tvalid.value = self.valid_words[row]
            dut.tdd_tx_on.value = self.tdd_override.get(k, self.tdd_words[row])

            self.tx_raw.append(as_int(dut.tx_out_data))
            sel = as_int(dut.orx_sel)
            enabled = bool(as_int(dut.orx_en))
            if len(self.tx_raw) - self.processed >= BLOCK:
                self._process()

            settling = self.switch.step(sel, enabled)
            valid = int(enabled and k not in self.gaps)
            tdest = self.wrong_tags.get(k, sel)
            if not enabled:
                data = 0
            elif settling:
                data = self.switch.noise()
            else:
                data = self.obs_word(sel, k)
            dut.s_axis_obs_tvalid.value = valid
            dut.s_axis_obs_tdest.value = tdest
            dut.s_axis_obs_tdata.value = data
            self.obs_sent.append((valid, tdest, data))
            self.cycle += 1

    # RECORDS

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
