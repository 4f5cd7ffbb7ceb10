"""Unit tests of a wide hdp_cfr pair against cfr_model.py run on the combined sequence."""

import itertools
import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import cfr_model as model
from model import cfr as spec
from test_cfr import bump, design_pulse, multicarrier, pack_iq, papr_db, quantize, random_pulse, unpack_iq

STAGE_LATENCY = 29
LATENCY = 2 * STAGE_LATENCY
SKIP_DELAY = (12, STAGE_LATENCY + 12)  # beats from the peak's beat to its count
PAIR_CHANNEL = 0
DISABLED = 0xFFFF
FLUSH = LATENCY + 50


class Beat:
    __slots__ = ("rst", "flush", "even", "odd", "valid", "extra", "threshold", "window", "write")

    def __init__(self, rst, threshold, window):
        self.rst = rst
        self.flush = 0
        self.even = (0, 0)
        self.odd = (0, 0)
        self.valid = False
        self.extra = (0, 0)
        self.threshold = threshold
        self.window = window
        self.write = None


class WideSchedule:
    """Beat-by-beat stimulus of the pair; settings stay as last set."""

    def __init__(self):
        self.beats = []
        self.threshold = (DISABLED, DISABLED)
        self.window = (1, 1)
        self.models = []  # per stretch: first beat, samples and the model's peaks

    def _add(self, rst=1):
        beat = Beat(rst, self.threshold, self.window)
        self.beats.append(beat)
        return beat

    def settings(self, threshold, window):
        self.threshold = tuple(threshold)
        self.window = tuple(window)

    def reset(self, length=3):
        for _ in range(length):
            self._add(rst=0)

    def flush(self):
        self._add().flush = 1

    def idle(self, length):
        for _ in range(length):
            self._add()

    def write_pulse(self, stage, taps, channel=PAIR_CHANNEL):
        for tap, (hi, hq) in enumerate(taps):
            self._add().write = (channel, stage, tap, pack_iq(hi, hq))

    def samples(self, xi, xq, valid=None, extra=None):
        """Combined samples, two a beat; valid and extra are given per beat."""
        assert len(xi) % 2 == 0
        for t in range(len(xi) // 2):
            beat = self._add()
            beat.valid = True if valid is None else bool(valid[t])
            if beat.valid:
                beat.even = (int(xi[2 * t]), int(xq[2 * t]))
                beat.odd = (int(xi[2 * t + 1]), int(xq[2 * t + 1]))
            if extra is not None:
                beat.extra = (int(extra[t][0]) & 7, int(extra[t][1]) & 7)

    def sides(self, beat):
        flag = 8 if beat.valid else 0
        return flag | beat.extra[0], flag | beat.extra[1]

    def expected(self):
        """Expected words and sides of both lanes and the even lane's count at each falling edge."""
        total = len(self.beats)
        even = [0] * (total + 1)
        odd = [0] * (total + 1)
        even_side = [0] * (total + 1)
        odd_side = [0] * (total + 1)
        skip = [0] * (total + 1)
        start = None
        for index in range(total + 1):
            cleared = index == total or self.beats[index].rst == 0 or self.beats[index].flush
            if cleared and start is not None:
                self._segment(start, index, (even, odd, even_side, odd_side, skip))
                start = None
            if not cleared and start is None:
                start = index
        return even, odd, even_side, odd_side, skip

    def _segment(self, start, end, out):
        """One stretch between resets or flushes, with the settings of its first beat and the
        pulses written in it. Tests write pulses only before the traffic of a stretch."""
        even, odd, even_side, odd_side, skip = out
        beats = self.beats[start:end]
        stores = [spec.CfrStageState() for _ in range(2)]
        # Settings may change only while the stretch has had no traffic.
        first = next((beat for beat in beats if beat.valid), beats[-1])
        traffic = False
        for beat in beats:
            traffic = traffic or beat.valid
            if traffic:
                assert (beat.threshold, beat.window) == (first.threshold, first.window)
            if beat.write is None:
                continue
            assert not traffic, "a pulse write after traffic in one stretch"
            channel, stage, tap, word = beat.write
            if channel == PAIR_CHANNEL and tap < model.TAPS:
                stores[stage].write_tap(tap, unpack_iq(word))
        xi = np.zeros(2 * len(beats), dtype=np.int64)
        xq = np.zeros(2 * len(beats), dtype=np.int64)
        valid = np.zeros(2 * len(beats), dtype=bool)
        for t, beat in enumerate(beats):
            xi[2 * t], xq[2 * t] = beat.even
            xi[2 * t + 1], xq[2 * t + 1] = beat.odd
            valid[2 * t] = valid[2 * t + 1] = beat.valid
        threshold, window = first.threshold, first.window
        stages = [model.CfrStage(threshold[s], window[s], pulse_list(stores[s])) for s in range(2)]
        yi, yq, skipped = model.cfr(xi, xq, valid, stages)
        for t, beat in enumerate(beats):
            at = start + t + LATENCY
            if at <= end:
                even[at] = pack_iq(yi[2 * t], yq[2 * t])
                odd[at] = pack_iq(yi[2 * t + 1], yq[2 * t + 1])
                even_side[at], odd_side[at] = self.sides(beat)
        events = []
        for stage in range(2):
            events += [start + n // 2 + SKIP_DELAY[stage] for n in skipped[stage]]
        events = np.sort(np.array(events, dtype=np.int64))
        for at in range(start + 1, end + 1):
            skip[at] = min(int(np.searchsorted(events, at, side="right")), model.SKIP_MAX)
        accepted = model.CfrStage(threshold[0], window[0]).run(xi, xq, valid)[2]
        self.models.append({"start": start, "end": end, "xi": xi, "xq": xq, "valid": valid,
                            "skipped": skipped, "peaks": accepted})


def pulse_list(store):
    return [(int(h[0]), int(h[1])) for h in store.pulse()]


async def drive(dut, schedule):
    """Drive the pair; returns what each falling edge saw, a word as None when unknown."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.threshold.value = DISABLED | (DISABLED << 16)
    dut.window.value = 0
    dut.in_data.value = 0
    dut.in_side.value = 0
    dut.wide.value = 1
    seen = [None]
    last = None
    for index in range(len(schedule.beats) + 1):
        await FallingEdge(dut.clk)
        if index > 0:
            words = []
            for name in ("even_out_data", "odd_out_data"):
                value = getattr(dut, name).value
                words.append(int(value) if value.is_resolvable else None)
            seen.append((words[0], words[1], int(dut.even_out_side.value), int(dut.odd_out_side.value),
                         int(dut.even_skipped.value)))
        if index == len(schedule.beats):
            break
        beat = schedule.beats[index]
        settings = (beat.rst, beat.threshold, beat.window)
        if settings != last:
            dut.rst_n.value = beat.rst
            dut.wide_threshold.value = beat.threshold[0] | (beat.threshold[1] << 16)
            dut.wide_window.value = beat.window[0] | (beat.window[1] << 4)
            last = settings
        dut.flush.value = beat.flush
        even_side, odd_side = schedule.sides(beat)
        dut.even_data.value = pack_iq(*beat.even)
        dut.odd_data.value = pack_iq(*beat.odd)
        dut.even_side.value = even_side
        dut.odd_side.value = odd_side
        if beat.write is None:
            dut.pulse_valid.value = 0
        else:
            channel, stage, tap, word = beat.write
            dut.pulse_valid.value = 1
            dut.pulse_channel.value = channel
            dut.pulse_stage.value = stage
            dut.pulse_tap.value = tap
            dut.pulse_data.value = word
    return seen


async def run(dut, schedule):
    """Drive the schedule and compare both lanes and the count in every cycle."""
    expected = schedule.expected()
    seen = await drive(dut, schedule)
    errors = 0
    for index in range(1, len(schedule.beats)):
        before = schedule.beats[index - 1]
        if before.rst == 0 or before.flush:
            continue
        want = tuple(int(column[index]) for column in expected)
        if seen[index] != want:
            if errors < 10:
                got = seen[index]
                dut._log.error(
                    "beat %d: got %s %s sides %x %x skipped %d, expected %s %s sides %x %x skipped %d", index,
                    "unknown" if got[0] is None else unpack_iq(got[0]),
                    "unknown" if got[1] is None else unpack_iq(got[1]), got[2], got[3], got[4],
                    unpack_iq(want[0]), unpack_iq(want[1]), want[2], want[3], want[4])
            errors += 1
    assert errors == 0, f"{errors} mismatching beats"
    return seen


def begin(threshold=(DISABLED, DISABLED), window=(1, 1)):
    schedule = WideSchedule()
    schedule.settings(threshold, window)
    schedule.reset(4)
    schedule.idle(4)
    return schedule


def spikes(length, places, rng, low=14000, high=20000):
    """Single-sample peaks at the given samples of an otherwise quiet sequence."""
    xi = np.zeros(length, dtype=np.int64)
    xq = np.zeros(length, dtype=np.int64)
    for n in places:
        amplitude = int(rng.integers(low, high))
        angle = float(rng.uniform(-math.pi, math.pi))
        xi[n] = int(round(amplitude * math.cos(angle)))
        xq[n] = int(round(amplitude * math.sin(angle)))
    return xi, xq


def peaks_found(schedule):
    """First-stage peaks of every stretch, as samples of the combined sequence."""
    return [n for stretch in schedule.models for n in stretch["peaks"]]


# ---------------------------------------------------------------- tests


@cocotb.test()
async def test_wide_even_odd_peaks(dut):
    """Isolated peaks at even and odd samples, cut to the threshold through the unit impulse."""
    schedule = begin(threshold=(12000, 11000), window=(3, 2))
    length = 1200
    xi = np.zeros(length)
    xq = np.zeros(length)
    for centre, amplitude, phase in ((100, 20000, 0.3), (301, 15000, 2.0), (500, 31000, -1.2),
                                     (703, 11500, 0.0), (900.5, 18000, 1.0), (1051, 16000, -2.5)):
        bi, bq = bump(length, centre, amplitude, phase, width=2.0)
        xi += bi
        xq += bq
    schedule.samples(quantize(xi), quantize(xq))
    schedule.idle(FLUSH)
    await run(dut, schedule)
    found = peaks_found(schedule)
    assert any(n % 2 == 0 for n in found) and any(n % 2 == 1 for n in found)


@cocotb.test()
async def test_wide_windows(dut):
    """Every half-window from 1 to 8 in both stages, with equal maxima and near misses across lanes."""
    rng = np.random.default_rng(17)
    schedule = WideSchedule()
    pulse = random_pulse(rng)
    for window in range(1, 9):
        schedule.settings((9000, 8000), (window, 9 - window))
        schedule.reset(3)
        schedule.write_pulse(0, pulse)
        schedule.write_pulse(1, design_pulse(0.12))
        blocks = []
        for gap in range(1, 11):
            for first in (0, 1):
                block = np.zeros(48, dtype=np.int64)
                block[10 + first] = 15000
                block[10 + first + gap] = 15000 + int(rng.integers(-1, 2))
                blocks.append(block)
        xi = np.concatenate(blocks)
        xq = np.concatenate([np.roll(b, 1) // 3 for b in blocks])
        noise = quantize(rng.normal(0, 6000, 800))
        xi = np.concatenate([xi, noise])
        xq = np.concatenate([xq, quantize(rng.normal(0, 6000, 800))])
        schedule.samples(xi, xq)
        schedule.idle(FLUSH)
    await run(dut, schedule)


@cocotb.test()
async def test_wide_equal_neighbours(dut):
    """Two samples of equal envelope and different phase side by side, within a beat and across
    beats, in each stage: the earlier is the peak, and its own excess must be used."""
    rng = np.random.default_rng(23)
    schedule = WideSchedule()
    for threshold in ((9000, DISABLED), (DISABLED, 9000)):
        for window in (1, 2, 5):
            schedule.settings(threshold, (window, window))
            schedule.reset(3)
            schedule.write_pulse(0, random_pulse(rng))
            schedule.write_pulse(1, random_pulse(rng))
            xi = []
            xq = []
            for first in (0, 1):
                for pair in (((15000, 0), (0, 15000)), ((0, -15000), (-15000, 0)), ((9000, 12000), (12000, -9000))):
                    block_i = np.zeros(80, dtype=np.int64)
                    block_q = np.zeros(80, dtype=np.int64)
                    for k, (vi, vq) in enumerate(pair):
                        block_i[30 + first + k] = vi
                        block_q[30 + first + k] = vq
                    xi.extend(block_i)
                    xq.extend(block_q)
            schedule.samples(np.array(xi), np.array(xq))
            schedule.idle(FLUSH)
    await run(dut, schedule)
    assert {n % 2 for n in peaks_found(schedule)} == {0, 1}


@cocotb.test()
async def test_wide_written_pulses(dut):
    """Written pulses of both stages applied across the lanes to peaks of both parities."""
    rng = np.random.default_rng(8)
    schedule = begin()
    schedule.write_pulse(0, random_pulse(rng))
    schedule.write_pulse(1, random_pulse(rng))
    schedule.write_pulse(0, random_pulse(rng), channel=1)
    schedule.settings((10000, 9000), (4, 2))
    schedule.idle(4)
    length = 3000
    places = list(range(40, length - 100, 77)) + list(range(81, length - 100, 131))
    xi, xq = spikes(length, sorted(set(places)), rng)
    xi = xi + quantize(rng.normal(0, 1500, length))
    xq = xq + quantize(rng.normal(0, 1500, length))
    schedule.samples(np.clip(xi, -32768, 32767), np.clip(xq, -32768, 32767))
    schedule.idle(FLUSH)
    await run(dut, schedule)
    found = peaks_found(schedule)
    assert len(found) > 20 and {n % 2 for n in found} == {0, 1}


@cocotb.test()
async def test_wide_busy_boundaries(dut):
    """Four overlapping pulses and a fifth peak 61 to 64 samples after the first, from both parities
    of the first, in each stage: at q + 62 the fifth is skipped, and at q + 63 it takes the generator
    pair of the first peak while that pair finishes its pulse. The skipped count is checked at the
    end of every case."""
    rng = np.random.default_rng(99)
    schedule = WideSchedule()
    cases = []
    for stage in (0, 1):
        threshold = (9000, DISABLED) if stage == 0 else (DISABLED, 9000)
        for first_odd in (0, 1):
            for delta in (61, 62, 63, 64):
                for spread in ((4, 8, 12), (3, 17, 40), (2, 5, 58), (1, 30, 45)):
                    schedule.settings(threshold, (1, 1))
                    schedule.reset(3)
                    schedule.write_pulse(stage, random_pulse(rng))
                    base = 40 + first_odd
                    places = [base] + [base + o for o in spread] + [base + delta, base + delta + 70]
                    xi, xq = spikes(260, places, rng)
                    schedule.samples(xi, xq)
                    schedule.idle(FLUSH)
                    cases.append((len(schedule.beats), spread, delta))
    seen = await run(dut, schedule)
    skipped = 0
    for end, spread, delta in cases:
        # a spike one sample after another is no peak with W = 1, so the first three stay busy
        want = 1 if delta <= 62 and spread[0] > 1 else 0
        if seen[end][4] != want:
            dut._log.error("case %s, fifth at q + %d: skipped %d, expected %d", spread, delta, seen[end][4], want)
            skipped += 1
    assert skipped == 0, f"{skipped} cases with an unexpected skipped count"


@cocotb.test()
async def test_wide_skip_boundaries(dut):
    """Four pulses at even or odd samples and a fifth peak at q + 62 (skipped) or q + 63 (served)."""
    rng = np.random.default_rng(5)
    schedule = WideSchedule()
    cases = []
    for first_odd in (0, 1):
        for step in (3, 4):
            for delta in (62, 63):
                schedule.settings((9000, DISABLED), (1, 1))
                schedule.reset(3)
                schedule.idle(2)
                base = 50 + first_odd
                places = [base, base + step, base + 2 * step, base + 3 * step, base + delta]
                xi, xq = spikes(200, places, rng)
                schedule.samples(xi, xq)
                schedule.idle(FLUSH)
                cases.append((len(schedule.beats), first_odd, step, delta))
    seen = await run(dut, schedule)
    wrong = []
    for end, first_odd, step, delta in cases:
        want = 1 if delta == 62 else 0
        if seen[end][4] != want:
            wrong.append((first_odd, step, delta, seen[end][4]))
    assert not wrong, f"unexpected skipped counts (parity, step, delta, count): {wrong}"


@cocotb.test()
async def test_wide_successive_even_peaks(dut):
    """Peaks on three successive even samples, and on alternating lanes, in both stages at once."""
    rng = np.random.default_rng(14)
    schedule = begin()
    schedule.write_pulse(0, random_pulse(rng))
    schedule.write_pulse(1, random_pulse(rng))
    schedule.settings((16384, 14000), (1, 1))
    schedule.idle(4)
    patterns = (
        [0.9, 0.5, 0.8, 0.3, 0.7, 0.2],
        [0.5, 0.9, 0.3, 0.8, 0.2, 0.7],
        [0.9, 0.5, 0.4, 0.8, 0.7, 0.2],
        [0.2, 0.9, 0.8, 0.3, 0.2, 0.7],
    )
    xi = []
    xq = []
    for repeat in range(6):
        for pattern in patterns:
            block = np.zeros(140)
            block[40:46] = pattern
            phase = float(rng.uniform(-math.pi, math.pi))
            xi.extend(quantize(32767 * block * math.cos(phase)))
            xq.extend(quantize(32767 * block * math.sin(phase)))
    schedule.samples(np.array(xi), np.array(xq))
    schedule.idle(FLUSH)
    await run(dut, schedule)
    found = set(peaks_found(schedule))
    runs = [q for q in found if q + 2 in found and q + 4 in found]
    assert {q % 2 for q in runs} == {0, 1}, "no three peaks on successive samples of one lane"


@cocotb.test()
async def test_wide_random_gaps(dut):
    """Random settings, pulses and traffic with gap beats, with resets in the middle of traffic."""
    rng = np.random.default_rng(2027)
    schedule = begin()
    for segment in range(5):
        threshold = tuple(int(v) for v in rng.integers(2000, 20000, 2))
        window = tuple(int(v) for v in rng.integers(0, 16, 2))
        schedule.settings(threshold, window)
        schedule.reset(2)
        for stage in range(2):
            if rng.random() < 0.75:
                schedule.write_pulse(stage, random_pulse(rng))
        schedule.idle(4)
        length = 2 * int(rng.integers(500, 900))
        scale = float(rng.uniform(3000, 12000))
        xi = quantize(rng.normal(0, scale, length))
        xq = quantize(rng.normal(0, scale, length))
        valid = rng.random(length // 2) > 0.1
        extra = rng.integers(0, 8, (length // 2, 2))
        schedule.samples(xi, xq, valid, extra)
        if segment % 2 == 0:
            schedule.reset(int(rng.integers(1, 4)))
            schedule.idle(2)
        else:
            schedule.idle(FLUSH)
    await run(dut, schedule)


@cocotb.test()
async def test_wide_dense_skips(dut):
    """Dense peaks exhaust the generator pairs and the even lane counts both lanes' skips."""
    schedule = begin()
    schedule.settings((3000, 3000), (1, 1))
    length = 4000
    n = np.arange(length)
    xi = quantize(12000 * np.cos(2 * np.pi * 0.11 * n))
    xq = quantize(12000 * np.sin(2 * np.pi * 0.23 * n))
    schedule.samples(xi, xq)
    schedule.idle(FLUSH)
    seen = await run(dut, schedule)
    skipped = schedule.models[-1]["skipped"]
    assert seen[-1][4] > 0 and {q % 2 for q in skipped[0] + skipped[1]} == {0, 1}


@cocotb.test()
async def test_wide_flush(dut):
    """A mode-change flush with peaks and pulses in flight: the outputs equal the model from the
    first new sample, and the pulse reads as the unit impulse until it is written again."""
    rng = np.random.default_rng(31)
    schedule = begin()
    schedule.write_pulse(0, random_pulse(rng))
    schedule.write_pulse(1, random_pulse(rng))
    schedule.settings((7000, 6500), (3, 5))
    schedule.idle(4)
    for round_index in range(3):
        length = 2 * int(rng.integers(150, 400))
        xi = quantize(rng.normal(0, 7000, length))
        xq = quantize(rng.normal(0, 7000, length))
        schedule.samples(xi, xq)
        schedule.flush()
        if round_index == 1:
            schedule.write_pulse(0, random_pulse(rng))
        length = 2 * int(rng.integers(150, 400))
        xi = quantize(rng.normal(0, 7000, length))
        xq = quantize(rng.normal(0, 7000, length))
        schedule.samples(xi, xq)
    schedule.idle(FLUSH)
    seen = await run(dut, schedule)
    assert all(entry[0] is not None and entry[1] is not None for entry in seen[12:])


@cocotb.test()
async def test_wide_crest_factor(dut):
    """The multicarrier case of the narrow bench at two samples per beat."""
    xi, xq = multicarrier(seed=3)
    rms = math.sqrt(np.mean(xi.astype(float) ** 2 + xq.astype(float) ** 2))
    threshold = (int(rms * 10 ** (7.8 / 20)), int(rms * 10 ** (8.0 / 20)))
    schedule = begin()
    schedule.write_pulse(0, design_pulse(0.1))
    schedule.write_pulse(1, design_pulse(0.1))
    schedule.settings(threshold, (4, 4))
    schedule.idle(8)
    first = len(schedule.beats)
    schedule.samples(xi, xq)
    schedule.idle(FLUSH)
    seen = await run(dut, schedule)
    words = []
    for t in range(len(xi) // 2):
        words += [seen[first + t + LATENCY][0], seen[first + t + LATENCY][1]]
    yi = np.array([unpack_iq(w)[0] for w in words], dtype=np.int64)
    yq = np.array([unpack_iq(w)[1] for w in words], dtype=np.int64)
    papr_out = papr_db(yi, yq)
    dut._log.info("wide PAPR in %.2f dB, out %.2f dB", papr_db(xi, xq), papr_out)
    assert papr_out <= 8.0


# A wide pulse takes its taps from the store between the beat its peak enters the stage and the
# beat of its last product, so a write in that span may or may not be seen by it.
EMIT_LAST = 11 + model.TAPS // 2
TONE_THRESHOLD = 14000
TONE_WINDOW = 4


def tone_segment(schedule, rng, offset):
    """One run from reset: a tone above the stage 1 threshold, the 63 taps written under it one at
    a time, tap 62 landing offset beats after the beat of a peak, then single-tap rewrites."""
    schedule.settings((TONE_THRESHOLD, DISABLED), (TONE_WINDOW, 1))
    schedule.reset(3)
    start = len(schedule.beats)
    schedule.idle(8)
    length = 2000
    n = np.arange(length)
    phase = float(rng.uniform(0, 2 * np.pi))
    schedule.samples(quantize(21000 * np.cos(2 * np.pi * 0.0237 * n + phase)),
                     quantize(6000 * np.sin(2 * np.pi * 0.0237 * n + phase)))
    schedule.idle(FLUSH)
    end = len(schedule.beats)
    xi, xq, valid = combined(schedule, start, end)
    peaks = model.CfrStage(TONE_THRESHOLD, TONE_WINDOW).run(xi, xq, valid)[2]

    pulse = random_pulse(rng)
    at = start + 130
    for tap, (hi, hq) in enumerate(pulse[:-1]):
        schedule.beats[at].write = (PAIR_CHANNEL, 0, tap, pack_iq(hi, hq))
        at += int(rng.integers(2, 5))
    at = start + min(q // 2 for q in peaks if start + q // 2 + offset >= at) + offset
    schedule.beats[at].write = (PAIR_CHANNEL, 0, model.TAPS - 1, pack_iq(*pulse[-1]))
    for tap in rng.choice(model.TAPS, 4, replace=False):
        at += int(rng.integers(15, 35))
        value = (int(rng.integers(-12000, 12001)), int(rng.integers(-3000, 3001)))
        schedule.beats[at].write = (PAIR_CHANNEL, 0, int(tap), pack_iq(*value))
    assert at < start + length // 2 - 130
    return start, end


def combined(schedule, start, end):
    beats = schedule.beats[start:end]
    xi = np.array([v for beat in beats for v in (beat.even[0], beat.odd[0])], dtype=np.int64)
    xq = np.array([v for beat in beats for v in (beat.even[1], beat.odd[1])], dtype=np.int64)
    valid = np.repeat([beat.valid for beat in beats], 2)
    return xi, xq, valid


def check_tone_segment(dut, schedule, seen, start, end):
    """Compare one segment with the old-or-new choices; returns the errors and ambiguous samples."""
    xi, xq, valid = combined(schedule, start, end)
    _, _, accepted, skipped = model.CfrStage(TONE_THRESHOLD, TONE_WINDOW).run(xi, xq, valid)
    assert len(accepted) > 40 and not skipped

    store = spec.CfrStageState()
    history = [(-1, pulse_list(store))]
    for index in range(start, end):
        write = schedule.beats[index].write
        if write is not None and write[0] == PAIR_CHANNEL and write[1] == 0:
            store.write_tap(write[2], unpack_iq(write[3]))
            history.append((index - start, pulse_list(store)))
    assert len(history) > model.TAPS

    terms = {}
    for peak in accepted:
        c = model.excess(int(xi[peak]), int(xq[peak]), TONE_THRESHOLD)
        beat = peak // 2
        first = max(n for n, (at, _) in enumerate(history) if at < beat)
        choices = [pulse for at, pulse in history[first:] if at <= beat + EMIT_LAST]
        for k in range(model.TAPS):
            options = {model.pulse_term(c, p[k]) for p in choices}
            terms.setdefault(peak - model.CENTRE + k, []).append(sorted(options))

    errors = 0
    ambiguous = 0
    for m in range(2 * (end - start - LATENCY)):
        entry = seen[start + m // 2 + LATENCY]
        word = entry[m % 2]
        allowed = {pack_iq(0, 0)}
        if valid[m]:
            allowed = set()
            for pick in itertools.product(*terms.get(m, [])):
                acc_i = int(xi[m]) - sum(t[0] for t in pick)
                acc_q = int(xq[m]) - sum(t[1] for t in pick)
                allowed.add(pack_iq(model.saturate(acc_i), model.saturate(acc_q)))
        ambiguous += len(allowed) > 1
        if word not in allowed or entry[4] != 0:
            if errors < 10:
                shown = "unknown" if word is None else unpack_iq(word)
                dut._log.error("sample %d of beat %d: got %s skipped %d, expected one of %s", m,
                               start + m // 2 + LATENCY, shown, entry[4],
                               sorted(unpack_iq(a) for a in allowed)[:4])
            errors += 1
    return errors, ambiguous


@cocotb.test()
async def test_wide_pulse_written_under_traffic(dut):
    """Taps written one at a time while stage 1 of the pair cancels peaks: every tap of every pulse
    is the impulse or a written value, and no output bit is unknown."""
    rng = np.random.default_rng(64)
    schedule = WideSchedule()
    segments = [tone_segment(schedule, rng, offset) for offset in range(28, 46)]
    schedule.reset(3)
    seen = await drive(dut, schedule)

    unknown = [index for index in range(5, len(seen)) if seen[index][0] is None or seen[index][1] is None]
    assert not unknown, f"unknown output bits in {len(unknown)} beats, the first at beat {unknown[0]}"

    errors = 0
    ambiguous = 0
    for start, end in segments:
        found, choices = check_tone_segment(dut, schedule, seen, start, end)
        errors += found
        ambiguous += choices
    dut._log.info("%d segments, %d samples with old or new taps", len(segments), ambiguous)
    assert errors == 0, f"{errors} samples outside the old-or-new choices"
    assert ambiguous > 0
