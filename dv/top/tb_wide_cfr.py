from dataclasses import dataclass

import numpy as np

from model.build import CFR_STAGES, CFR_TAPS, LAT_CFR_STAGE, LAT_TOTAL
from model.cfr import PULSE_ONE
from model.channel import ChannelModel
from model.control import chan_addr
from tb_ofdm import Carrier, qam_points, to_fixed
from tb_sample import (
    CH_CFR_THRESHOLD,
    CH_CFR_WINDOW,
    CH_PULSE_ADDR,
    CH_PULSE_DATA,
    REG_CHAN_BASE,
    REG_CHAN_STRIDE,
    TAIL,
    Stimulus,
    compare,
    prepared,
)
from tb_stimulus import gaussian_iq, sinc_pulse

REG_WIDE_MODE = 0x054
LAT_CFR_STAGE_WIDE = 29
WIDE_LATENCY = LAT_TOTAL - CFR_STAGES * (LAT_CFR_STAGE - LAT_CFR_STAGE_WIDE)
FULL_SCALE = 32768
DISABLED = 0x8000
ODD_LANE_THRESHOLDS = (9000, 9500)
ODD_LANE_WINDOWS = (7, 1)

# NR AT 737.28 MSPS
WIDE_SAMPLE_RATE = 737.28e6
WIDE_FFT_SIZE = 24576  # 30 kHz subcarriers
WIDE_CP_LENGTH = 1728  # 144 samples at 61.44 Msps
WIDE_CP_FIRST = 1920
SUBCARRIER_SPACING = 30e3
PRB_SUBCARRIERS = 12

# Two 100 MHz carriers of 273 PRBs side by side, 50 MHz either side of the centre, 198.3 MHz occupied
WIDE_NR_CARRIERS = (Carrier(-1667, 273), Carrier(1667, 273))


@dataclass
class WideTransmitter:
    """Pair k as one transmitter, with the narrow channel model that runs its combined sequence."""

    pair: int
    model: ChannelModel
    skipped_total: int = 0
    last: object = None

    @property
    def even(self):
        return 2 * self.pair

    @property
    def odd(self):
        return 2 * self.pair + 1


# BRING-UP
async def set_wide_mode(bench, mask):
    apb = bench.apb()
    await apb.write(REG_WIDE_MODE, mask)
    word = int.from_bytes(await apb.read(REG_WIDE_MODE), "little")
    assert word == mask, f"WIDE_MODE reads 0x{word:x} after a write of 0x{mask:x}"


async def wide_prepared(dut, pairs):
    """Bench out of reset with the given pairs wide, a narrow model per channel and a combined model per
    wide pair."""
    bench, models = await prepared(dut)
    # Release the table and arm stand-ins, so that the mode change reaches the banks through the
    # design's own sequencer
    dut.tb_standin.value = 0
    assert 2 * max(pairs) + 1 < bench.channels, f"build of {bench.channels} channels has no pair {max(pairs)}"

    # Channel 2k+1 keeps settings of its own from narrow mode, which the wide transmitter must not use
    for pair in pairs:
        await write_cfr(bench, 2 * pair + 1, ODD_LANE_THRESHOLDS, ODD_LANE_WINDOWS)
    await set_wide_mode(bench, sum(1 << pair for pair in pairs))
    wide = {pair: WideTransmitter(pair, ChannelModel(bench.build)) for pair in pairs}
    return bench, models, wide


async def configure_wide(bench, transmitter, thresholds, windows, pulses=(None, None)):
    """CFR settings of a wide transmitter, written through channel 2k."""
    await write_cfr(bench, transmitter.even, thresholds, windows, pulses)
    transmitter.model.configure(thresholds, windows, pulses)


async def write_cfr(bench, channel, thresholds, windows, pulses=(None, None)):
    base = REG_CHAN_BASE + REG_CHAN_STRIDE * channel
    apb = bench.apb()
    await apb.write(base + CH_CFR_THRESHOLD, (thresholds[1] & 0xFFFF) << 16 | (thresholds[0] & 0xFFFF))
    await apb.write(base + CH_CFR_WINDOW, (windows[1] & 0xF) << 8 | (windows[0] & 0xF))
    for stage, taps in enumerate(pulses):
        if taps is None:
            continue
        await apb.write(base + CH_PULSE_ADDR, stage << 8)
        for tap_i, tap_q in taps:
            await apb.write(base + CH_PULSE_DATA, (int(tap_q) & 0xFFFF) << 16 | (int(tap_i) & 0xFFFF))


async def configure_narrow(bench, models, channel, thresholds, windows, pulses=(None, None)):
    await write_cfr(bench, channel, thresholds, windows, pulses)
    models[channel].configure(thresholds, windows, pulses)


# STIMULUS
def wide_stimulus(bench, beats):
    """Stimulus of the given number of beats plus a tail of gaps, so every sample leaves."""
    return Stimulus(beats + TAIL, bench.channels)


def place(stim, pair, sample, amplitude, phase):
    """Sample s(sample) of pair's combined sequence."""
    cycle, lane = divmod(sample, 2)
    stim.i[cycle, 2 * pair + lane] = int(round(amplitude * np.cos(phase)))
    stim.q[cycle, 2 * pair + lane] = int(round(amplitude * np.sin(phase)))


def set_sequence(stim, pair, s_i, s_q, valid_beats=None):
    """Combined sequence onto the two lanes, with a valid flag per beat driven on both lanes."""
    beats = len(s_i) // 2
    for lane in range(2):
        stim.i[:beats, 2 * pair + lane] = s_i[lane:2 * beats:2]
        stim.q[:beats, 2 * pair + lane] = s_q[lane:2 * beats:2]
    if valid_beats is None:
        valid_beats = np.ones(beats, dtype=np.int64)
    for lane in range(2):
        stim.valid[:beats, 2 * pair + lane] = valid_beats


def background(rng, stim, pair, rms=1500):
    """Noise on every beat up to the tail, both lanes valid."""
    beats = stim.cycles - TAIL
    s_i, s_q = gaussian_iq(rng, 2 * beats, rms)
    set_sequence(stim, pair, s_i, s_q)


def sequence_of(stim, pair):
    """Combined sequence of a pair, as I, Q and a valid flag per sample (lane 2k's tvalid for both)."""
    n = stim.cycles
    s_i = np.empty(2 * n, dtype=np.int64)
    s_q = np.empty(2 * n, dtype=np.int64)
    for lane in range(2):
        s_i[lane::2] = stim.i[:, 2 * pair + lane]
        s_q[lane::2] = stim.q[:, 2 * pair + lane]
    valid = np.repeat(stim.valid[:, 2 * pair], 2)
    return s_i, s_q, valid


def combined(stim, pair):
    """One-channel stimulus at one sample per cycle that carries the pair's combined sequence."""
    s_i, s_q, valid = sequence_of(stim, pair)
    narrow = Stimulus(2 * stim.cycles, 1)
    narrow.i[:, 0] = s_i
    narrow.q[:, 0] = s_q
    narrow.valid[:, 0] = valid
    narrow.tdd[:, 0] = np.repeat(stim.tdd[:, 2 * pair], 2)
    narrow.rst_n[:] = np.repeat(stim.rst_n, 2)
    return narrow


def identity_with_centre(centre):
    taps = np.zeros((CFR_TAPS, 2), dtype=np.int64)
    taps[CFR_TAPS // 2, 0] = int(round(centre * PULSE_ONE))
    return taps


# CHECKS
def check_wide(transmitter, stim, rec, log, label=""):
    """Both lanes of a wide transmitter against the narrow model run on its combined sequence; returns
    the number of differing lane samples.

    Lane 2k+L of cycle r carries output y(2b + L) of beat b = r - WIDE_LATENCY. Beats before the run are
    the gaps of the previous run's tail."""
    expected = transmitter.model.run(combined(stim, transmitter.pair), 0)
    transmitter.last = expected
    transmitter.skipped_total += expected.skipped
    bad = []
    for r in range(stim.cycles):
        beat = r - WIDE_LATENCY
        for lane in range(2):
            channel = 2 * transmitter.pair + lane
            if beat < 0:
                want = (1, 0, 0, 0)
            else:
                k = 2 * beat + lane + LAT_TOTAL
                if k >= len(expected.valid):
                    continue
                want = (1, int(expected.valid[k]), int(expected.i[k]), int(expected.q[k]))
            seen = (int(rec.tready[r, channel]), int(rec.valid[r, channel]), int(rec.i[r, channel]),
                    int(rec.q[r, channel]))
            if rec.known[r] and want == seen:
                continue
            bad.append((r, lane, beat, want, seen))
    for r, lane, beat, want, seen in bad[:10]:
        sample = 2 * beat + lane
        log.error("%spair %d cycle %d lane %d (sample %d): expected tready %d valid %d (%d, %d), seen %s%s", label,
                  transmitter.pair, r, lane, sample, *want, "" if rec.known[r] else "unknown ", seen)
        if beat >= 0:
            log.error("%s  input s(%d) = (%d, %d), valid %d", label, sample, stim.i[beat, 2 * transmitter.pair + lane],
                      stim.q[beat, 2 * transmitter.pair + lane], stim.valid[beat, 2 * transmitter.pair])
    if bad:
        log.error("%spair %d: %d lane samples differ from the model, first in cycle %d", label, transmitter.pair,
                  len(bad), bad[0][0])
    return len(bad)


def check_narrow(models, channels, stim, rec, log, label=""):
    failures = 0
    for channel in channels:
        expected = models[channel].run(stim, channel)
        models[channel].last = expected
        models[channel].skipped_total = getattr(models[channel], "skipped_total", 0) + expected.skipped
        failures += len(compare(expected, rec, channel, log, label=label, stim=stim))
    return failures


async def run_wide(dut, bench, wide, stim, models=None, narrow=(), label=""):
    """Drive the stimulus and check every wide pair, and the given narrow channels, against the model."""
    rec = await bench.run(stim)
    failures = 0
    for transmitter in wide.values():
        failures += check_wide(transmitter, stim, rec, dut._log, label)
    if narrow:
        failures += check_narrow(models, narrow, stim, rec, dut._log, label)
    return rec, failures


async def read_skipped(bench, channel):
    return int.from_bytes(await bench.apb().read(chan_addr(channel, "CFR_SKIPPED")), "little")


async def skipped_errors(bench, wide, models=None, narrow=()):
    """CFR_SKIPPED of channel 2k counts both lanes and equals the model's count since the mode change;
    channel 2k+1 reads zero."""
    errors = []
    for transmitter in wide.values():
        even = await read_skipped(bench, transmitter.even)
        odd = await read_skipped(bench, transmitter.odd)
        if even != transmitter.skipped_total:
            errors.append(f"ch{transmitter.even}: CFR_SKIPPED {even}, model {transmitter.skipped_total}")
        if odd != 0:
            errors.append(f"ch{transmitter.odd}: CFR_SKIPPED {odd} while paired, expected 0")
    for channel in narrow:
        seen = await read_skipped(bench, channel)
        want = getattr(models[channel], "skipped_total", 0)
        if seen != want:
            errors.append(f"ch{channel}: CFR_SKIPPED {seen}, model {want}")
    return errors


# NR DOWNLINK AT 737.28 MSPS
def occupied_edge(carriers=WIDE_NR_CARRIERS):
    return max(abs(c.offset) + c.prbs * PRB_SUBCARRIERS // 2 for c in carriers) * SUBCARRIER_SPACING


def wide_band_pulse(carriers=WIDE_NR_CARRIERS):
    """Kaiser-windowed lowpass whose edge is the occupied edge at the wide rate, tap 31 at one."""
    return sinc_pulse(occupied_edge(carriers) / WIDE_SAMPLE_RATE)


def wide_nr_downlink(rng, samples, rms, carriers=WIDE_NR_CARRIERS):
    """Fully loaded downlink at 737.28 Msps from the start of a half subframe, as complex floats of the
    given rms."""
    symbols = []
    total = 0
    number = 0
    while total < samples:
        grid = np.zeros(WIDE_FFT_SIZE, dtype=complex)
        for carrier in carriers:
            width = carrier.prbs * PRB_SUBCARRIERS
            bins = (carrier.offset - width // 2 + np.arange(width)) % WIDE_FFT_SIZE
            grid[bins] = qam_points(rng, width, carrier.qam)
        body = np.fft.ifft(grid)
        prefix = WIDE_CP_FIRST if number == 0 else WIDE_CP_LENGTH
        symbols.append(np.concatenate([body[-prefix:], body]))
        total += prefix + WIDE_FFT_SIZE
        number += 1
    z = np.concatenate(symbols)[:samples]
    return z / np.sqrt(np.mean(np.abs(z) ** 2)) * rms


def wide_nr_fixed(seed, samples, rms):
    return to_fixed(wide_nr_downlink(np.random.default_rng(seed), samples, rms))
