import cocotb
import numpy as np

from model import align, control, lms, pa, signals
from model.control import At, ControlModel, Outcome, State, Status
from tb_control import Bench
from tb_loop import LAT_PORT, AdaptingChannel, Loop, Source, configure_channels, read_capture, wait_loop
from test_cover_states import (CAPTURE_LEN, CONV_LOOSE, CONV_NEVER, MU_EXP, PLIM_ENABLE, SWEEPS, TRIP_DELAY,
                               VERIFY_MARGIN, WAIT_TIMEOUT, WIN, StateRun, bad_fields, hold_tdd_low, tdd_low_for)
from test_singular_capture import (TONE_AMPLITUDE, TONE_EDGE, TONE_EP_PEAK, TONE_FREQUENCY, Channel,
                                   equilibrated_pivots)

ROWS = 16384
LAMBDA_EXP = 20

# SOURCE ROWS OF CHANNEL 0
QAM_END = 11264
SPIKE_FIRST = QAM_END
SPIKE_END = 13312
TDD_LOW_FIRST = SPIKE_END
TDD_LOW_END = 14336
TONE_FIRST = TDD_LOW_END + TONE_EDGE

# Rows presented when a CAPTURE or VERIFY is pushed, so that its window stays inside one segment
QAM_PUSH = (128, 10300)
SPIKE_PUSH = (SPIKE_FIRST + 70, SPIKE_FIRST + 500)
TONE_PUSH = (TDD_LOW_FIRST + 96, TDD_LOW_FIRST + 512)

# Full-scale corners, one every SPIKE_PERIOD rows of a white signal of amplitude 0.5 to 0.8. The
# observation of each corner is inverted and scaled by SPIKE_GAIN, and the ADC scale is lowered to fit
# it. The LMS target at the last node is then about 4, outside the table range, while the corners
# carry too little energy to pull the gain normalisation round.
SPIKE_PERIOD = 256
SPIKE_GAIN = -8.0 * np.exp(-0.35j)
SPIKE_ADC_SCALE = 0.1
SPIKE_LEN = 1024
SPIKE_MU_EXP = 4
SPIKE_SWEEPS_POLY = 12  # POLY has one try, since a kept table commit leaves it
SPIKE_SWEEPS_TABLE = 4
SPIKE_ROUNDS_TABLE = 3

# The white part of the spike segment lies above the reset EP_PEAK, and the corners (0.4 % of the rows)
# put its 0.1 % CCDF amplitude above full scale. Its captures run with EP_PEAK at full scale, so that
# nothing is left out, as for the tone.
SPIKE_EP_PEAK = 0x8000

TONE_LEN = 1024
WORSE_DRIVE = 2.0  # PA drive factor that makes every bank of the tests worse than its baseline
PEAK_ANY = 0  # ALIGN_MIN_PEAK that accepts any correlation peak


# STIMULUS


def spike_segment(rows, seed=7):
    rng = np.random.default_rng(seed)
    x = rng.uniform(0.5, 0.8, rows) * np.exp(2j * np.pi * rng.random(rows))
    corners = np.array([1 + 1j, -1 + 1j, -1 - 1j, 1 - 1j]) * 0.99999
    spikes = np.zeros(rows, dtype=bool)
    for number, row in enumerate(range(SPIKE_PERIOD // 2, rows, SPIKE_PERIOD)):
        x[row] = corners[number % 4]
        spikes[row] = True
    return x, spikes


def cover_loop(bench):
    """QAM on every channel, and on channel 0 a spike segment, a TDD-low segment and a tone switched on."""
    source = Source(bench.channels, ROWS)
    for c in range(bench.channels):
        source.set_channel(c, signals.qam16(ROWS, 0.2, seed=3 + 101 * c, periodic=True))
    x = source.x[:, 0].copy()
    x[SPIKE_FIRST:SPIKE_END], spikes = spike_segment(SPIKE_END - SPIKE_FIRST)
    x[TDD_LOW_FIRST:TONE_FIRST] = 0.0
    n = np.arange(ROWS - TONE_FIRST)
    x[TONE_FIRST:] = TONE_AMPLITUDE * np.exp(2j * np.pi * TONE_FREQUENCY * n)
    source.set_channel(0, x)
    source.tdd[TDD_LOW_FIRST:TDD_LOW_END, 0] = 0
    drive = pa.obo_drive(signals.from_fixed(*signals.to_fixed(signals.qam16(ROWS, 0.2, seed=3, periodic=True))))
    loop = Loop(bench, source, drive)
    loop.spike_rows = np.zeros(ROWS, dtype=bool)
    loop.spike_rows[SPIKE_FIRST:SPIKE_END] = spikes
    return loop


class SpikeAmplifier:
    """The channel's PA with the output of every spike row inverted and scaled."""

    def __init__(self, loop, inner):
        self.loop = loop
        self.inner = inner

    def stream(self, x):
        first = self.loop.processed
        y = self.inner.stream(x)
        rows = self.loop.input_index(np.arange(first, first + len(y)) - LAT_PORT)
        return np.where(self.loop.spike_rows[rows], y * SPIKE_GAIN, y)


# ONE CHANNEL, WITH ITS CELLS


class CoverChannel(AdaptingChannel):
    """Pushes each CAPTURE and VERIFY while the source rows suit its window, and keeps the command cell
    of every record, named as in coverage_model.py."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.cells = set()
        self.window = QAM_PUSH if self.ch == 0 else None
        self.full_read = False
        self.image = None
        self.alignment = None

    async def rows(self, window):
        first, last = window
        while not first <= self.loop.input_index(self.loop.cycle) <= last:
            await self.bench.cycles(16)

    def note(self, cmd, before, status):
        cell = f"{control.Op(cmd.op).name} {State(before).name} {Status(status).name}"
        self.cells.add(cell)
        self.log.info(f"cell {cell}")

    async def step(self, cmd, outcome=None, timeout_cycles=400000, next_index=None):
        if cmd.op in (control.Op.CAPTURE, control.Op.VERIFY) and self.window is not None:
            await self.rows(self.window)
        before = self.model.chan[self.ch].state
        record = await super().step(cmd, outcome, timeout_cycles, next_index)
        self.note(cmd, before, record.status)
        return record

    async def observe(self, length=None, win=None):
        c = self.model.chan[self.ch]
        length = c.last_capture[0] if length is None else length
        win = c.last_win if win is None else win
        # The tone capture opens on zeros, which the head search of read_capture cannot place, so both
        # memories are read in full and matched as a whole.
        if self.full_read:
            self.image, start = await Channel.read_capture(self, self.capture_pushed), None
        else:
            self.image, start = await read_capture(self.bench, self.loop, self.ch, length, self.capture_pushed)
        self.alignment = align.align(self.image, win, self.corr_len, self.min_peak, self.ep_peak)
        self.capture_start = start
        if self.alignment.status != align.ALIGN_OK:
            self.aligned = None
            self.log.info(f"ch{self.ch} capture at loop cycle {start}: the model finds ALIGN_RANGE")
            return self.alignment
        self.aligned = align.stream(self.image, self.alignment)
        self.log.info(f"ch{self.ch} capture at loop cycle {start}: lag {self.alignment.lag}, "
                      f"fraction {self.alignment.mu}, EP {self.model_ep():.3e}")
        return self.alignment

    def singular(self):
        """SOLVE outcome from the equilibrated pivots of the aligned capture."""
        if self.alignment is None or self.alignment.status != align.ALIGN_OK:
            return False
        diagonal, pivots = equilibrated_pivots(self.image, self.alignment, self.bench.order, self.bench.depth,
                                               2.0 ** -LAMBDA_EXP)
        if pivots is None:
            self.log.info(f"ch{self.ch}: zero diagonal in R")
            return True
        threshold = control.bits_f32(control.GLOBAL["SINGULAR_THRESHOLD"].reset)
        self.log.info(f"ch{self.ch}: least pivot {pivots.min():.3e}, threshold {threshold:.3e}")
        return bool(pivots.min() < threshold)


class CellRun(StateRun):
    """A StateRun whose channel keeps its cells, with the PA and ALIGN settings the cells need."""

    def __init__(self, bench, loop, model, ch):
        super().__init__(bench, loop, model, ch)
        self.chan = CoverChannel(bench, loop, model, ch)
        self.drive = loop.paths[ch].pa.drive

    @property
    def cells(self):
        return self.chan.cells

    async def step(self, cmd, outcome=None, next_index=None):
        return await self.chan.step(cmd, outcome, next_index=next_index)

    async def margin(self, value):
        await self.bench.write_reg("VERIFY_MARGIN", control.f32_bits(value))
        self.model.verify_margin = value

    async def min_peak(self, bits):
        await self.bench.write_reg("ALIGN_MIN_PEAK", bits)
        self.chan.min_peak = bits

    async def ep_peak(self, value):
        await self.bench.write_reg("EP_PEAK", value)
        self.chan.ep_peak = value

    async def worse(self, on):
        """A PA driven harder than the bank was fitted for, with the rise test at its reset margin."""
        self.loop.set_pa(self.ch, drive=self.drive * (WORSE_DRIVE if on else 1.0))
        await self.margin(control.bits_f32(control.GLOBAL["VERIFY_MARGIN"].reset) if on else VERIFY_MARGIN)

    async def round(self, verify=False):
        await self.step(control.capture(self.ch, CAPTURE_LEN))
        await self.step(control.align(self.ch, WIN))
        await self.step(control.solve(self.ch))
        await self.step(control.commit(self.ch))
        if verify:
            await self.step(control.verify(self.ch))

    async def table_candidate(self):
        await self.step(control.capture(self.ch, CAPTURE_LEN))
        await self.step(control.align(self.ch, WIN))
        await self.step(control.lms(self.ch, MU_EXP, SWEEPS))
        await self.step(control.commit(self.ch))

    # ROLLBACKS

    async def verify_rolls_back(self):
        await self.worse(True)
        await self.step(control.verify(self.ch))
        await self.worse(False)

    async def fit_rolls_back(self, cmd):
        await self.worse(True)
        await self.step(control.capture(self.ch, CAPTURE_LEN))
        await self.step(control.align(self.ch, WIN))
        await self.step(cmd)
        await self.worse(False)

    # SINGULAR

    async def lms_singular(self, rounds, sweeps):
        """LMS on captures of the spike segment, each kept result committed, until one leaves the table
        range, then a COMMIT with nothing staged."""
        path = self.loop.paths[self.ch]
        await self.ep_peak(SPIKE_EP_PEAK)
        for number in range(rounds):
            inner, scale = path.pa, path.adc_scale
            path.pa, path.adc_scale = SpikeAmplifier(self.loop, inner), SPIKE_ADC_SCALE
            self.chan.window = SPIKE_PUSH
            await self.step(control.capture(self.ch, SPIKE_LEN))
            path.pa, path.adc_scale = inner, scale
            self.chan.window = QAM_PUSH
            await self.min_peak(PEAK_ANY)
            await self.step(control.align(self.ch, WIN))
            await self.min_peak(control.GLOBAL["ALIGN_MIN_PEAK"].reset)
            record = await self.step(control.lms(self.ch, SPIKE_MU_EXP, sweeps))
            result = self.model.chan[self.ch].last_lms
            if result is not None:
                last = lms.words_to_complex(result.table[-2:])
                self.bench.log.info(f"ch{self.ch} spike round {number + 1}: model table at the last two nodes "
                                    f"{last[0]:.3f}, {last[1]:.3f}")
            if record.status != Status.OK or number == rounds - 1:
                break
            await self.step(control.commit(self.ch))
        if record.status == Status.SINGULAR:
            await self.step(control.commit(self.ch))
        await self.ep_peak(control.GLOBAL["EP_PEAK"].reset)

    async def solve_singular(self):
        """A tdd_on capture that starts on the zeros ahead of the tone, so the tone comes on inside the
        correlation length and leaves R singular."""
        await self.ep_peak(TONE_EP_PEAK)
        await self.chan.rows(TONE_PUSH)
        self.chan.window = None
        await self.step(control.capture(self.ch, TONE_LEN, trig_tdd=True))
        self.chan.window = QAM_PUSH
        self.chan.full_read = True
        await self.step(control.align(self.ch, WIN))
        self.chan.full_read = False
        await self.step(control.solve(self.ch, LAMBDA_EXP), Outcome(singular=self.chan.singular()))
        await self.step(control.commit(self.ch))
        await self.ep_peak(control.GLOBAL["EP_PEAK"].reset)

    # TRIPS

    async def trip_kind(self, kind):
        """StateRun.trip with its cell kept. Its record matched the model when no error was added."""
        ops = {"capture": "CAPTURE", "verify": "VERIFY", "commit": "COMMIT", "align": "ALIGN"}
        op = ops.get(kind) or control.Op(self.fit().op).name
        before = self.state
        errors = len(self.errors)
        await self.trip(kind)
        if len(self.errors) == errors:
            self.cells.add(f"{op} {State(before).name} FAULT")

    async def trip_lms(self):
        """The power limit trips while an LMS of the converged polynomial stage runs."""
        ch = self.ch
        bench = self.bench
        await self.step(control.capture(ch, CAPTURE_LEN))
        await self.step(control.align(ch, WIN))
        await bench.write_reg("PLIM_THRESHOLD", 1, ch)
        before = self.state
        cmd = control.lms(ch, MU_EXP, SWEEPS)
        await bench.push(cmd)
        await bench.cycles(TRIP_DELAY)
        await bench.write_reg("PLIM_CONFIG", PLIM_ENABLE, ch)
        record = (await bench.collect(1, 8 * WAIT_TIMEOUT, poll=8))[0]
        assert record.tag == cmd.tag, f"ch{ch} record {record} for {cmd}"
        expected = self.model.execute(cmd, Outcome(fault=True, aligned=self.chan.aligned))
        if record.status != expected:
            self.errors.append(f"ch{ch} {State(before).name} LMS with a trip: {Status(record.status).name}, "
                               f"model {Status(expected).name}")
        self.chan.note(cmd, before, record.status)
        await bench.write_reg("PLIM_CONFIG", 0, ch)
        await bench.write_reg("PLIM_THRESHOLD", control.CHANNEL["PLIM_THRESHOLD"].reset, ch)


# BENCH


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    loop = cover_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("WAIT_TIMEOUT", WAIT_TIMEOUT)
    await bench.write_reg("VERIFY_MARGIN", control.f32_bits(VERIFY_MARGIN))
    model = ControlModel(bench.channels, verify_margin=VERIFY_MARGIN, conv_threshold=CONV_LOOSE, nodes=bench.nodes)
    await wait_loop(bench, loop, 9000)
    return bench, loop, model


def finish(bench, loop, runs, wanted):
    loop.stop()
    errors = [error for run in runs for error in run.errors]
    reached = set().union(*(run.cells for run in runs))
    missing = sorted(set(wanted) - reached)
    bench.log.info(f"{len(reached)} command cells reached: {', '.join(sorted(reached))}")
    assert not errors, "; ".join(errors)
    assert not missing, f"cells not reached: {', '.join(missing)}"


# TESTS


IDLE_CELLS = ["STATUS IDLE OK", "CAPTURE IDLE BAD_COMMAND", "ALIGN IDLE BAD_COMMAND", "SOLVE IDLE BAD_COMMAND",
              "LMS IDLE BAD_COMMAND", "COMMIT IDLE BAD_COMMAND", "COMMIT IDLE NOTHING_STAGED", "VERIFY IDLE STATE",
              "ALIGN IDLE NO_CAPTURE", "SOLVE IDLE NO_CAPTURE", "LMS IDLE NOT_CONVERGED", "CAPTURE IDLE OK",
              "ALIGN IDLE ALIGN_RANGE", "SOLVE IDLE NOT_ALIGNED", "CAPTURE IDLE TIMEOUT", "CAPTURE IDLE CAPTURE_ABORT",
              "ALIGN IDLE OK", "SOLVE IDLE OK", "COMMIT IDLE LATE", "COMMIT IDLE TIMEOUT", "COMMIT IDLE OK",
              "CLEAR POLY OK", "SOLVE IDLE SINGULAR", "CAPTURE IDLE FAULT", "ALIGN IDLE FAULT", "SOLVE IDLE FAULT",
              "COMMIT IDLE FAULT", "CLEAR FAULT OK", "CLEAR IDLE OK"]


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def idle_outcomes(dut):
    """Every IDLE cell on channels 0 and 1: refusals, ALIGN_RANGE, TIMEOUT, CAPTURE_ABORT, LATE, a tone
    that ends SINGULAR, trips in every job, and CLEAR in POLY after one round."""
    bench, loop, model = await start(dut)
    run = CellRun(bench, loop, model, 0)
    ch = 0

    # Refusals
    await run.step(control.status(ch))
    for cmd in bad_fields(ch):
        await run.step(cmd)
    for cmd in (control.commit(ch), control.verify(ch), control.align(ch, WIN), control.solve(ch),
                control.lms(ch, MU_EXP, SWEEPS)):
        await run.step(cmd)

    # No acceptable peak
    await run.min_peak(0x3F800000)
    await run.step(control.capture(ch, CAPTURE_LEN))
    await run.step(control.align(ch, WIN))
    await run.step(control.solve(ch))
    await run.min_peak(control.GLOBAL["ALIGN_MIN_PEAK"].reset)
    await run.check_live("IDLE refusals")

    # TDD low past WAIT_TIMEOUT, then TDD low inside the window
    low_until = await tdd_low_for(bench, loop, ch, WAIT_TIMEOUT + 2000)
    run.chan.window = None
    await run.step(control.capture(ch, CAPTURE_LEN, trig_tdd=True), Outcome(capture="timeout"))
    await wait_loop(bench, loop, low_until + 200)
    await run.chan.rows((QAM_PUSH[0], QAM_PUSH[1] - 2400))
    rise = await tdd_low_for(bench, loop, ch, 2000)
    hold_tdd_low(loop, ch, rise + 200, rise + 260)
    await run.step(control.capture(ch, CAPTURE_LEN, trig_tdd=True), Outcome(capture="abort"))
    await wait_loop(bench, loop, rise + 600)
    run.chan.window = QAM_PUSH
    await run.check_live("IDLE timeouts")

    # Staged candidate, then CLEAR in POLY
    await run.step(control.capture(ch, CAPTURE_LEN))
    await run.step(control.align(ch, WIN))
    await run.step(control.solve(ch))
    past = (loop.cycle - 5000) & 0xFFFFFFFF
    await run.step(control.commit(ch, At.SAMPLE, past), next_index=loop.cycle)
    ahead = (loop.cycle + 8 * WAIT_TIMEOUT) & 0xFFFFFFFF
    await run.step(control.commit(ch, At.SAMPLE, ahead), Outcome(commit="timeout"), next_index=loop.cycle)
    await run.step(control.commit(ch))
    await run.step(control.clear(ch))
    await run.check_live("IDLE staged")

    # Tone switched on
    await run.solve_singular()
    await run.check_live("IDLE tone")

    # Trips on channel 1, whose source is QAM only
    other = CellRun(bench, loop, model, 1)
    for kind in ("capture", "align", "fit", "commit"):
        if kind == "fit":
            await other.step(control.capture(1, CAPTURE_LEN))
        await other.trip_kind(kind)
        await other.check_live(f"IDLE trip of {kind}")
        await other.step(control.clear(1))
    await other.step(control.clear(1))
    finish(bench, loop, [run, other], IDLE_CELLS)


POLY_CELLS = ["LMS POLY NOT_CONVERGED", "VERIFY POLY ROLLED_BACK", "SOLVE IDLE STALE_CAPTURE",
              "SOLVE POLY ROLLED_BACK", "LMS POLY NO_CAPTURE", "LMS POLY NOT_ALIGNED", "LMS POLY STALE_CAPTURE",
              "LMS POLY ROLLED_BACK", "COMMIT POLY NOTHING_STAGED", "SOLVE POLY SINGULAR", "LMS POLY FAULT",
              "CLEAR FAULT OK"]


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def poly_outcomes(dut):
    """ROLLED_BACK of VERIFY, SOLVE and LMS in POLY, the LMS refusals before and after convergence,
    SINGULAR of SOLVE, and a trip during LMS."""
    bench, loop, model = await start(dut)
    run = CellRun(bench, loop, model, 0)
    ch = 0

    # One round, then a VERIFY with the PA driven harder returns to IDLE and leaves its capture stale
    await run.round()
    await run.step(control.lms(ch, MU_EXP, SWEEPS))
    await run.verify_rolls_back()
    assert run.state == State.IDLE, f"ch0 after the rollback: {State(run.state).name}"
    await run.step(control.solve(ch))
    await run.check_live("POLY first round")

    # Two rounds, the SOLVE of the second refit rolls it back
    await run.round()
    await run.round()
    await run.fit_rolls_back(control.solve(ch))
    await run.round(verify=True)
    live = await bench.channel_status(ch)
    assert live["state"] == State.POLY and live["converged"], f"ch0 after the rounds: {live}"
    await run.check_live("POLY rounds")

    # LMS refusals once converged
    other = CellRun(bench, loop, model, 1)
    await other.step(control.capture(1, CAPTURE_LEN))
    await other.step(control.clear(1))
    await run.step(control.lms(ch, MU_EXP, SWEEPS))
    await run.step(control.capture(ch, CAPTURE_LEN))
    await run.step(control.lms(ch, MU_EXP, SWEEPS))
    await run.step(control.align(ch, WIN))
    await run.step(control.solve(ch))
    await run.step(control.commit(ch))
    await run.step(control.lms(ch, MU_EXP, SWEEPS))
    await run.fit_rolls_back(control.lms(ch, MU_EXP, SWEEPS))
    await run.check_live("POLY LMS refusals")

    # SINGULAR
    await run.solve_singular()
    await run.check_live("POLY singular")

    # Trip during LMS
    await run.trip_lms()
    await run.check_live("POLY trip of LMS")
    await run.clear()
    finish(bench, loop, [run, other], POLY_CELLS)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def poly_lms_singular(dut):
    """An LMS of the converged polynomial stage that leaves the table range, in one try."""
    bench, loop, model = await start(dut)
    run = CellRun(bench, loop, model, 0)
    await run.reach(State.POLY)
    await run.lms_singular(1, SPIKE_SWEEPS_POLY)
    await run.check_live("POLY singular")
    await run.step(control.clear(0))
    finish(bench, loop, [run], ["LMS POLY SINGULAR", "COMMIT POLY NOTHING_STAGED", "CLEAR POLY OK"])


def table_cells(state):
    name = state.name
    return [f"LMS {name} ROLLED_BACK", f"VERIFY {name} ROLLED_BACK", f"LMS {name} SINGULAR",
            f"COMMIT {name} NOTHING_STAGED", f"CLEAR {name} OK"]


async def run_table_state(dut, state):
    """ROLLED_BACK of LMS and VERIFY, an LMS that leaves the table range and CLEAR, in TABLE or TRACKING."""
    bench, loop, model = await start(dut)
    run = CellRun(bench, loop, model, 0)
    await run.reach(state)

    # A later table commit rolled back by the next LMS, then by VERIFY
    await run.table_candidate()
    await run.fit_rolls_back(control.lms(0, MU_EXP, SWEEPS))
    await run.table_candidate()
    await run.verify_rolls_back()
    await run.check_live(f"{state.name} rollbacks")
    assert run.state == state, f"ch0 left {state.name}: {State(run.state).name}"

    await run.lms_singular(SPIKE_ROUNDS_TABLE, SPIKE_SWEEPS_TABLE)
    await run.check_live(f"{state.name} singular")
    assert run.state == state, f"ch0 left {state.name}: {State(run.state).name}"
    await run.step(control.clear(0))
    finish(bench, loop, [run], table_cells(state))


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def table_outcomes(dut):
    """ROLLED_BACK, SINGULAR and CLEAR in TABLE."""
    await run_table_state(dut, State.TABLE)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def tracking_outcomes(dut):
    """ROLLED_BACK, SINGULAR and CLEAR in TRACKING."""
    await run_table_state(dut, State.TRACKING)
