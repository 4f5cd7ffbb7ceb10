"""Unit tests of hdp_cfr against the bench model in cfr_model.py and the pulse store of model.cfr."""

import itertools
import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import cfr_model as model
from model import cfr as spec

LATENCY = 2 * model.STAGE_LATENCY
CHANNEL = 1
OTHER_CHANNEL = 0
SKIP_DELAY = (12, model.STAGE_LATENCY + 12)
FLUSH = LATENCY + 80
DISABLED = 0xFFFF


def pack_iq(i, q):
    return ((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF)


def unpack_iq(word):
    i = word & 0xFFFF
    q = (word >> 16) & 0xFFFF
    return i - ((i & 0x8000) << 1), q - ((q & 0x8000) << 1)


class Cycle:
    __slots__ = ("rst", "i", "q", "side", "threshold", "window", "write")

    def __init__(self, rst, threshold, window):
        self.rst = rst
        self.i = 0
        self.q = 0
        self.side = 0
        self.threshold = threshold
        self.window = window
        self.write = None


class Schedule:
    """Cycle-by-cycle stimulus; settings stay as last set."""

    def __init__(self):
        self.cycles = []
        self.threshold = (DISABLED, DISABLED)
        self.window = (1, 1)

    def _add(self, rst=1):
        cycle = Cycle(rst, self.threshold, self.window)
        self.cycles.append(cycle)
        return cycle

    def settings(self, threshold, window):
        self.threshold = tuple(threshold)
        self.window = tuple(window)

    def reset(self, length=3):
        for _ in range(length):
            self._add(rst=0)

    def idle(self, length):
        for _ in range(length):
            self._add()

    def write_pulse(self, stage, taps, channel=CHANNEL):
        for tap, (hi, hq) in enumerate(taps):
            cycle = self._add()
            cycle.write = (channel, stage, tap, pack_iq(hi, hq))

    def samples(self, xi, xq, valid=None, side=None):
        for n, (si, sq) in enumerate(zip(xi, xq)):
            assert -32768 <= si <= 32767 and -32768 <= sq <= 32767
            cycle = self._add()
            ok = True if valid is None else bool(valid[n])
            extra = 0 if side is None else int(side[n]) & 0x7
            cycle.i = int(si) if ok else 0
            cycle.q = int(sq) if ok else 0
            cycle.side = (8 if ok else 0) | extra

    def expected(self):
        """Expected output word, side and skipped count at each falling edge."""
        total = len(self.cycles)
        out_word = [0] * (total + 1)
        out_side = [0] * (total + 1)
        skip = [0] * (total + 1)
        start = None
        for index in range(total + 1):
            in_reset = index == total or self.cycles[index].rst == 0
            if in_reset and start is not None:
                self._segment(start, index, out_word, out_side, skip)
                start = None
            elif not in_reset and start is None:
                start = index
        return out_word, out_side, skip

    def _segment(self, start, end, out_word, out_side, skip):
        """Fill the expectations of one stretch of cycles with reset high.

        The stretch is modelled piece by piece, split where the settings change or a
        pulse is written after traffic. Tests do either only after a full flush.
        """
        stores = [spec.CfrStageState() for _ in range(2)]
        events = []
        piece = start
        while piece < end:
            settings = (self.cycles[piece].threshold, self.cycles[piece].window)
            stop = piece
            traffic = False
            while stop < end:
                cycle = self.cycles[stop]
                if (cycle.threshold, cycle.window) != settings:
                    break
                if traffic and cycle.write is not None:
                    break
                traffic = traffic or bool(cycle.side & 8)
                stop += 1
            cycles = self.cycles[piece:stop]
            for cycle in cycles:
                if cycle.write is None:
                    continue
                channel, stage, tap, word = cycle.write
                if channel != CHANNEL or tap >= model.TAPS:
                    continue
                stores[stage].write_tap(tap, unpack_iq(word))
            xi = np.array([c.i for c in cycles], dtype=np.int64)
            xq = np.array([c.q for c in cycles], dtype=np.int64)
            valid = np.array([bool(c.side & 8) for c in cycles])
            threshold, window = settings
            stages = [model.CfrStage(threshold[s], window[s], pulse_list(stores[s])) for s in range(2)]
            yi, yq, skipped = model.cfr(xi, xq, valid, stages)
            for n, cycle in enumerate(cycles):
                at = piece + n + LATENCY
                if at <= end:
                    out_word[at] = pack_iq(yi[n], yq[n])
                    out_side[at] = cycle.side
            for stage in range(2):
                events += [piece + n + SKIP_DELAY[stage] for n in skipped[stage]]
            piece = stop
        events = np.sort(np.array(events, dtype=np.int64))
        for at in range(start + 1, end + 1):
            skip[at] = min(int(np.searchsorted(events, at, side="right")), model.SKIP_MAX)


def pulse_list(store):
    return [(int(h[0]), int(h[1])) for h in store.pulse()]


def narrow_pair(dut):
    """Hold the bench's wide pair narrow, so that its lane 1 runs beside the narrow build."""
    dut.wide.value = 0
    dut.flush.value = 0
    dut.wide_threshold.value = DISABLED | (DISABLED << 16)
    dut.wide_window.value = 0
    for name in ("even_data", "even_side", "odd_data", "odd_side"):
        getattr(dut, name).value = 0


async def drive(dut, schedule, mirror=None):
    """Drive the schedule; returns what each falling edge saw, the data as None when unknown.

    With a list as mirror, each cycle also adds whether lane 1 of the wide-capable pair, held
    narrow, showed exactly what the narrow build showed."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    narrow_pair(dut)
    seen = [None]
    last = None
    for index in range(len(schedule.cycles) + 1):
        await FallingEdge(dut.clk)
        if index > 0:
            data = dut.out_data.value
            word = int(data) if data.is_resolvable else None
            seen.append((word, int(dut.out_side.value), int(dut.skipped.value)))
            if mirror is not None:
                mirror.append(str(dut.odd_out_data.value) == str(data)
                              and str(dut.odd_out_side.value) == str(dut.out_side.value)
                              and str(dut.odd_skipped.value) == str(dut.skipped.value))
        if index == len(schedule.cycles):
            break
        cycle = schedule.cycles[index]
        settings = (cycle.rst, cycle.threshold, cycle.window)
        if settings != last:
            dut.rst_n.value = cycle.rst
            dut.threshold.value = cycle.threshold[0] | (cycle.threshold[1] << 16)
            dut.window.value = cycle.window[0] | (cycle.window[1] << 4)
            last = settings
        dut.in_data.value = pack_iq(cycle.i, cycle.q)
        dut.in_side.value = cycle.side
        if cycle.write is None:
            dut.pulse_valid.value = 0
        else:
            channel, stage, tap, word = cycle.write
            dut.pulse_valid.value = 1
            dut.pulse_channel.value = channel
            dut.pulse_stage.value = stage
            dut.pulse_tap.value = tap
            dut.pulse_data.value = word
    return seen


async def run(dut, schedule, check=True):
    """Drive the schedule and compare every cycle; returns the captured output."""
    expected_word, expected_side, expected_skip = schedule.expected()
    mirror = []
    seen = await drive(dut, schedule, mirror)
    differ = [index for index, same in enumerate(mirror) if not same]
    assert not differ, f"the wide-capable build in narrow mode differs in {len(differ)} cycles, " \
        f"the first at cycle {differ[0] + 1}"
    errors = 0
    for index in range(1, len(schedule.cycles)):
        word, side, skip = seen[index]
        if not check or schedule.cycles[index - 1].rst == 0:
            continue
        want = (expected_word[index], expected_side[index], int(expected_skip[index]))
        if (word, side, skip) != want:
            if errors < 10:
                shown = "unknown" if word is None else unpack_iq(word)
                dut._log.error(
                    "cycle %d: got data %s side %x skipped %d, expected data %s side %x skipped %d",
                    index, shown, side, skip, unpack_iq(want[0]), want[1], want[2])
            errors += 1
    assert errors == 0, f"{errors} mismatching cycles"
    return [entry[0] for entry in seen[1:len(schedule.cycles)]]


def begin(threshold=(DISABLED, DISABLED), window=(1, 1)):
    schedule = Schedule()
    schedule.settings(threshold, window)
    schedule.reset(4)
    schedule.idle(4)
    return schedule


def design_pulse(cutoff, taps=model.TAPS, beta=6.0):
    """Windowed sinc scaled so that the centre tap is one."""
    k = np.arange(taps) - model.CENTRE
    shape = np.sinc(2 * cutoff * k) * np.kaiser(taps, beta)
    shape = shape / shape[model.CENTRE]
    return [(int(round(v * model.PULSE_ONE)), 0) for v in shape]


def random_pulse(rng):
    taps = []
    for k in range(model.TAPS):
        scale = 16384 if k == model.CENTRE else int(rng.integers(0, 12000))
        taps.append((int(rng.integers(-scale, scale + 1)), int(rng.integers(-scale // 4, scale // 4 + 1))))
    taps[model.CENTRE] = (16384, 0)
    return taps


def bump(length, centre, amplitude, phase=0.0, width=3.0):
    n = np.arange(length)
    envelope = amplitude * np.exp(-0.5 * ((n - centre) / width) ** 2)
    return envelope * math.cos(phase), envelope * math.sin(phase)


def quantize(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


# ---------------------------------------------------------------- tests


@cocotb.test()
async def test_identity_clip(dut):
    """Unwritten pulses clip isolated peaks to the threshold."""
    schedule = begin(threshold=(12000, 11000), window=(3, 0))
    length = 600
    xi = np.zeros(length)
    xq = np.zeros(length)
    for centre, amplitude, phase in ((60, 20000, 0.3), (200, 15000, 2.0), (330, 31000, -1.2), (470, 11500, 0.0)):
        bi, bq = bump(length, centre, amplitude, phase)
        xi += bi
        xq += bq
    schedule.samples(quantize(xi), quantize(xq))
    schedule.idle(FLUSH)
    await run(dut, schedule)


@cocotb.test()
async def test_crafted_peaks(dut):
    """Isolated, clustered, window-edge, equal-neighbour and full-scale peaks."""
    schedule = begin()
    schedule.write_pulse(0, design_pulse(0.1))
    schedule.write_pulse(1, design_pulse(0.15))
    schedule.write_pulse(0, random_pulse(np.random.default_rng(5)), channel=OTHER_CHANNEL)
    schedule.settings((9000, 9500), (4, 8))
    schedule.idle(8)
    xi = []
    xq = []

    def put(i_values, q_values):
        xi.extend(int(v) for v in i_values)
        xq.extend(int(v) for v in q_values)

    # isolated
    bi, bq = bump(120, 60, 16000, 0.7)
    put(quantize(bi), quantize(bq))
    # six peaks within 63 samples, more than the four generators
    ci = np.zeros(200)
    cq = np.zeros(200)
    for centre in (20, 32, 44, 56, 68, 80):
        bi, bq = bump(200, centre, 14000 + 300 * centre % 2000, 0.2 * centre, width=1.5)
        ci += bi
        cq += bq
    put(quantize(ci), quantize(cq))
    # two equal maxima exactly W apart and W + 1 apart, and a plateau
    for gap in (3, 4, 5, 8, 9):
        block = np.zeros(40, dtype=np.int64)
        block[10] = 15000
        block[10 + gap] = 15000
        put(block, np.zeros(40))
    plateau = np.zeros(40, dtype=np.int64)
    plateau[10:14] = 14000
    put(plateau, plateau)
    # full-scale corners and a square wave at full scale
    corners = [(-32768, -32768), (32767, 32767), (-32768, 32767), (32767, -32768)]
    for ci_value, cq_value in corners:
        block_i = np.zeros(70, dtype=np.int64)
        block_q = np.zeros(70, dtype=np.int64)
        block_i[30] = ci_value
        block_q[30] = cq_value
        put(block_i, block_q)
    square = np.where((np.arange(64) // 4) % 2 == 0, 32767, -32768)
    put(square, -1 - square)
    schedule.samples(np.array(xi), np.array(xq))
    schedule.idle(FLUSH)
    await run(dut, schedule)


@cocotb.test()
async def test_gaps(dut):
    """Gaps inside and around peaks stay zero and move through the detector."""
    rng = np.random.default_rng(11)
    schedule = begin()
    schedule.write_pulse(0, design_pulse(0.12))
    schedule.write_pulse(1, design_pulse(0.12))
    schedule.settings((8000, 8500), (2, 5))
    schedule.idle(8)
    length = 1500
    xi = quantize(rng.normal(0, 5000, length))
    xq = quantize(rng.normal(0, 5000, length))
    valid = rng.random(length) > 0.2
    valid[100:140] = False
    side = rng.integers(0, 8, length)
    schedule.samples(xi, xq, valid, side)
    schedule.idle(FLUSH)
    await run(dut, schedule)


@cocotb.test()
async def test_disabled(dut):
    """Disabled stages pass every sample through unchanged at the same latency."""
    rng = np.random.default_rng(3)
    schedule = begin()
    schedule.write_pulse(0, design_pulse(0.1))
    schedule.write_pulse(1, design_pulse(0.1))
    length = 800
    xi = rng.integers(-32768, 32768, length)
    xq = rng.integers(-32768, 32768, length)
    side = rng.integers(0, 8, length)
    for threshold in ((DISABLED, DISABLED), (0x8000, 0x8000), (0x8000, 6000), (5000, 0xC000)):
        schedule.settings(threshold, (8, 2))
        schedule.idle(8)
        schedule.samples(xi, xq, None, side)
        schedule.idle(FLUSH)
    captured = await run(dut, schedule)
    start = 4 + 4 + 2 * model.TAPS + 8
    passed = captured[start + LATENCY - 1:start + LATENCY - 1 + length]
    assert passed == [pack_iq(a, b) for a, b in zip(xi, xq)]


@cocotb.test()
async def test_random_with_resets(dut):
    """Random settings, pulses and traffic, with resets in the middle of traffic."""
    rng = np.random.default_rng(2024)
    schedule = begin()
    for segment in range(4):
        threshold = tuple(int(v) for v in rng.integers(2000, 20000, 2))
        window = tuple(int(v) for v in rng.integers(0, 16, 2))
        for stage in range(2):
            if rng.random() < 0.75:
                schedule.write_pulse(stage, random_pulse(rng))
        schedule.settings(threshold, window)
        schedule.idle(4)
        length = int(rng.integers(700, 1400))
        scale = float(rng.uniform(3000, 12000))
        xi = quantize(rng.normal(0, scale, length))
        xq = quantize(rng.normal(0, scale, length))
        valid = rng.random(length) > 0.1
        side = rng.integers(0, 8, length)
        schedule.samples(xi, xq, valid, side)
        if segment % 2 == 0:
            schedule.reset(int(rng.integers(1, 4)))
            schedule.idle(2)
        else:
            schedule.idle(FLUSH)
    await run(dut, schedule)


@cocotb.test()
async def test_skip_count(dut):
    """Dense peaks exhaust the generators and the skipped count follows."""
    schedule = begin()
    schedule.settings((3000, 3000), (1, 1))
    length = 2000
    n = np.arange(length)
    xi = quantize(12000 * np.cos(2 * np.pi * 0.11 * n))
    xq = quantize(12000 * np.sin(2 * np.pi * 0.23 * n))
    schedule.samples(xi, xq)
    schedule.idle(FLUSH)
    await run(dut, schedule)
    assert int(dut.skipped.value) > 0


def multicarrier(seed, length=16384, carriers=12, samples_per_symbol=72, roll_off=0.1,
                 spacing=0.016, rms_dbfs=-12.0):
    """Sum of 16-QAM carriers with raised-cosine shaping."""
    rng = np.random.default_rng(seed)
    span = 8
    t = np.arange(-span * samples_per_symbol, span * samples_per_symbol + 1) / samples_per_symbol
    denominator = 1 - (2 * roll_off * t) ** 2
    singular = np.abs(denominator) < 1e-9
    shape = np.sinc(t) * np.cos(np.pi * roll_off * t) / np.where(singular, 1, denominator)
    shape = np.where(singular, np.pi / 4 * np.sinc(1 / (2 * roll_off)), shape)
    symbols_needed = length // samples_per_symbol + 4 * span
    levels = np.array([-3, -1, 1, 3])
    n = np.arange(length)
    signal = np.zeros(length, dtype=complex)
    for carrier in range(carriers):
        offset = (carrier - (carriers - 1) / 2) * spacing
        symbols = levels[rng.integers(0, 4, symbols_needed)] + 1j * levels[rng.integers(0, 4, symbols_needed)]
        upsampled = np.zeros(symbols_needed * samples_per_symbol, dtype=complex)
        upsampled[::samples_per_symbol] = symbols
        shaped = np.convolve(upsampled, shape)[len(shape) // 2 + 2 * span * samples_per_symbol:][:length]
        signal += shaped * np.exp(2j * np.pi * offset * n)
    signal *= 10 ** (rms_dbfs / 20) * 32768 / np.sqrt(np.mean(np.abs(signal) ** 2))
    return quantize(signal.real), quantize(signal.imag)


def papr_db(xi, xq):
    power = xi.astype(float) ** 2 + xq.astype(float) ** 2
    return 10 * math.log10(np.quantile(power, 0.999) / np.mean(power))


@cocotb.test()
async def test_crest_factor(dut):
    """PAPR at 0.1 % CCDF falls to 8.0 dB with at most 2.5 % added EVM."""
    xi, xq = multicarrier(seed=3)
    rms = math.sqrt(np.mean(xi.astype(float) ** 2 + xq.astype(float) ** 2))
    threshold = (int(rms * 10 ** (7.8 / 20)), int(rms * 10 ** (8.0 / 20)))
    schedule = begin()
    schedule.write_pulse(0, design_pulse(0.1))
    schedule.write_pulse(1, design_pulse(0.1))
    schedule.settings(threshold, (4, 4))
    schedule.idle(8)
    first = len(schedule.cycles)
    schedule.samples(xi, xq)
    schedule.idle(FLUSH)
    captured = await run(dut, schedule)
    words = captured[first + LATENCY - 1:first + LATENCY - 1 + len(xi)]
    yi = np.array([unpack_iq(w)[0] for w in words], dtype=np.int64)
    yq = np.array([unpack_iq(w)[1] for w in words], dtype=np.int64)
    papr_in = papr_db(xi, xq)
    papr_out = papr_db(yi, yq)
    error = np.sum((yi - xi).astype(float) ** 2 + (yq - xq).astype(float) ** 2)
    evm = math.sqrt(error / np.sum(xi.astype(float) ** 2 + xq.astype(float) ** 2))
    dut._log.info("thresholds %s, PAPR in %.2f dB, out %.2f dB, added EVM %.2f %%, skipped %d",
                  threshold, papr_in, papr_out, 100 * evm, int(dut.skipped.value))
    assert papr_out <= 8.0
    assert evm <= 0.025


# A pulse takes its taps from the store between the cycle its peak enters the stage and the cycle
# of its last tap, so a write in that span may or may not be seen by it.
EMIT_LAST = 11 + model.TAPS - 1
TONE_THRESHOLD = 14000
TONE_WINDOW = 4


def pulse_history(schedule, start, end, stage):
    """Cycles of the tap writes to one stage in a segment, each with the pulse after it."""
    store = spec.CfrStageState()
    history = [(-1, pulse_list(store))]
    for index in range(start, end):
        write = schedule.cycles[index].write
        if write is None or write[0] != CHANNEL or write[1] != stage:
            continue
        store.write_tap(write[2], unpack_iq(write[3]))
        history.append((index - start, pulse_list(store)))
    return history


def tap_choices(history, peak):
    """Pulses that the pulse of this peak may take each of its taps from."""
    first = max(n for n, (at, _) in enumerate(history) if at < peak)
    return [pulse for at, pulse in history[first:] if at <= peak + EMIT_LAST]


def tone_segment(schedule, rng, offset):
    """One run from reset: a tone above the stage 1 threshold, taps 0 to 62 written one APB write
    at a time under it, tap 62 landing offset cycles after a peak, then single-tap rewrites."""
    schedule.reset(3)
    start = len(schedule.cycles)
    schedule.idle(8)
    length = 1000
    n = np.arange(length)
    phase = float(rng.uniform(0, 2 * np.pi))
    xi = quantize(21000 * np.cos(2 * np.pi * 0.0237 * n + phase))
    xq = quantize(6000 * np.sin(2 * np.pi * 0.0237 * n + phase))
    schedule.samples(xi, xq)
    schedule.idle(FLUSH)
    end = len(schedule.cycles)

    # Peaks of the tone, known from the input alone
    cycles = schedule.cycles[start:end]
    si = np.array([c.i for c in cycles], dtype=np.int64)
    sq = np.array([c.q for c in cycles], dtype=np.int64)
    valid = np.array([bool(c.side & 8) for c in cycles])
    peaks = model.CfrStage(TONE_THRESHOLD, TONE_WINDOW).run(si, sq, valid)[2]

    # An APB write takes two to four cycles
    pulse = random_pulse(rng)
    at = start + 250
    for tap, (hi, hq) in enumerate(pulse[:-1]):
        schedule.cycles[at].write = (CHANNEL, 0, tap, pack_iq(hi, hq))
        at += int(rng.integers(2, 5))
    at = start + min(q for q in peaks if start + q + offset >= at) + offset
    schedule.cycles[at].write = (CHANNEL, 0, model.TAPS - 1, pack_iq(*pulse[-1]))
    for tap in rng.choice(model.TAPS, 4, replace=False):
        at += int(rng.integers(25, 60))
        value = (int(rng.integers(-12000, 12001)), int(rng.integers(-3000, 3001)))
        schedule.cycles[at].write = (CHANNEL, 0, int(tap), pack_iq(*value))
    assert at < start + length - 250
    return start, end


def check_tone_segment(dut, schedule, seen, start, end):
    """Compare one segment with the old-or-new choices; returns the errors and ambiguous samples."""
    cycles = schedule.cycles[start:end]
    si = np.array([c.i for c in cycles], dtype=np.int64)
    sq = np.array([c.q for c in cycles], dtype=np.int64)
    valid = np.array([bool(c.side & 8) for c in cycles])
    _, _, accepted, skipped = model.CfrStage(TONE_THRESHOLD, TONE_WINDOW).run(si, sq, valid)
    assert len(accepted) > 20 and not skipped
    history = pulse_history(schedule, start, end, 0)
    assert len(history) > model.TAPS

    # Stage 2 is disabled and passes the samples through
    terms = {}
    for peak in accepted:
        c = model.excess(int(si[peak]), int(sq[peak]), TONE_THRESHOLD)
        choices = tap_choices(history, peak)
        for k in range(model.TAPS):
            options = {model.pulse_term(c, p[k]) for p in choices}
            terms.setdefault(peak - model.CENTRE + k, []).append(sorted(options))

    errors = 0
    ambiguous = 0
    for m in range(end - start - LATENCY):
        word, side, skip = seen[start + m + LATENCY]
        allowed = {pack_iq(0, 0)}
        if valid[m]:
            allowed = set()
            for pick in itertools.product(*terms.get(m, [])):
                acc_i = int(si[m]) - sum(t[0] for t in pick)
                acc_q = int(sq[m]) - sum(t[1] for t in pick)
                allowed.add(pack_iq(model.saturate(acc_i), model.saturate(acc_q)))
        ambiguous += len(allowed) > 1
        if word not in allowed or side != cycles[m].side or skip != 0:
            if errors < 10:
                shown = "unknown" if word is None else unpack_iq(word)
                dut._log.error("cycle %d: got %s side %x skipped %d, expected one of %s side %x",
                               start + m + LATENCY, shown, side, skip,
                               sorted(unpack_iq(a) for a in allowed)[:4], cycles[m].side)
            errors += 1

    # Before the first write and after the last one the pulse is fixed, and the output there
    # equals the specification model run with that pulse.
    fixed = ((spec.identity_pulse(), 0, history[1][0] - EMIT_LAST - model.CENTRE),
             (np.array(history[-1][1]), history[-1][0] + model.TAPS, end - start - LATENCY))
    for pulse, lo, hi in fixed:
        y_i, y_q, _ = spec.cfr_stage(si, sq, valid, np.full(len(si), TONE_THRESHOLD),
                                     np.full(len(si), TONE_WINDOW), pulse)
        got = [seen[start + m + LATENCY][0] for m in range(lo, hi)]
        assert hi - lo > 100 and got == [pack_iq(y_i[m], y_q[m]) for m in range(lo, hi)]
    return errors, ambiguous


@cocotb.test()
async def test_pulse_written_under_traffic(dut):
    """Taps written one at a time while stage 1 cancels peaks: every tap of every pulse is the
    impulse or a written value, and no output bit is unknown."""
    rng = np.random.default_rng(63)
    schedule = begin(threshold=(TONE_THRESHOLD, DISABLED), window=(TONE_WINDOW, 1))
    segments = [tone_segment(schedule, rng, offset) for offset in range(60, 82)]
    schedule.reset(3)
    mirror = []
    seen = await drive(dut, schedule, mirror)
    differ = [index for index, same in enumerate(mirror) if not same]
    assert not differ, f"the wide-capable build in narrow mode differs in {len(differ)} cycles"

    unknown = [index for index in range(5, len(seen)) if seen[index][0] is None]
    assert not unknown, f"unknown output bits in {len(unknown)} cycles, the first at cycle {unknown[0]}"

    errors = 0
    ambiguous = 0
    for start, end in segments:
        found, choices = check_tone_segment(dut, schedule, seen, start, end)
        errors += found
        ambiguous += choices
    dut._log.info("%d segments, %d samples with old or new taps", len(segments), ambiguous)
    assert errors == 0, f"{errors} samples outside the old-or-new choices"
    assert ambiguous > 0
