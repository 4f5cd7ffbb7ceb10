import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [os.path.join(HERE, "..", "top"), os.path.join(HERE, "..", "unit", "obs")]

# The bench builds hdp_top with the PARAMETERS of its bench.mk, which the testbench helpers read
# from HDP_<NAME> when the simulator does not show the parameters as handles.
for word in os.environ.get("HDP_PARAMETERS", "").split():
    name, _, setting = word.partition("=")
    os.environ.setdefault(f"HDP_{name}", setting)
os.environ.setdefault("HDP_RANDOM_CYCLES", "1500")
# The capture layout of the observation model follows the build's cross terms
from model.build import simulated_build  # noqa: E402

os.environ.setdefault("OBS_CROSS_TERMS", str(simulated_build().cross_terms))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

import lms_reference  # noqa: E402
import obs_model  # noqa: E402
from model import control, lsq, pa  # noqa: E402
from model.control import ControlModel, Outcome, Status  # noqa: E402
from tb_control import Bench  # noqa: E402
from tb_loop import LAT_TAP, LOOP_DELAY, Loop, Source, as_int, configure_channels  # noqa: E402
from tb_loop import read_capture as read_loop_capture  # noqa: E402
from tb_sample import TAIL, Stimulus, check_channels, prepared, valid_latency  # noqa: E402
from tb_stimulus import gap_pattern, random_iq  # noqa: E402
from test_cross_terms import every_pairing_swaps, reset_during_cross_swap  # noqa: E402,F401
from test_sample_path import full_scale_last_node, random_traffic  # noqa: E402,F401
from test_sample_swap import swap_at_sample  # noqa: E402,F401
from test_table_storage import last_node_gaps_and_swaps, reset_during_stage_swap  # noqa: E402,F401
from test_wide_sample import wide_latency_per_mode, wide_random_traffic  # noqa: E402,F401
from test_wide_swap import wide_swap_even_odd  # noqa: E402,F401

CAPTURE_LEN = 512
ALIGN_WIN = 8
LAMBDA_EXP = 20
SETTLE = 128
SOURCE_LEN = 8192
ENVELOPE_TOP = 0.97  # uniform envelope up to this amplitude keeps the basis well conditioned
DRIVE = 0.3
CONDITION_MAX = 1e3
LSTSQ_TOLERANCE = 1e-3
EP_TOLERANCE = 1e-4
LMS_MU_EXP = 9
LMS_SWEEPS = 2
LMS_LEN = 256
POLY_ROUNDS_MAX = 4
LEASE_TIMEOUT = 300
OWN_FIT_MAX = 0.01  # relative distance of a channel's fit from its own model fit
OTHER_FIT_MARGIN = 2.0  # every other channel's model fit must be at least this much further away
MODEL_MARGIN = 16  # source rows ahead of a capture that fill the memory taps of the float model


# STIMULUS
def white_signal(samples, seed, top=ENVELOPE_TOP):
    """Independent samples, envelope uniform on [0, top], uniform phase."""
    rng = np.random.default_rng(seed)
    return rng.uniform(0.0, top, samples) * np.exp(2j * np.pi * rng.uniform(0.0, 1.0, samples))


def channel_pa(channel):
    """A PA with memory whose drive and filter differ a little from channel to channel."""
    turn = np.exp(1j * np.pi * channel / 4)
    taps = (1.0, (0.12 - 0.06j) * turn, (0.04 + 0.03j) * np.conj(turn))
    return DRIVE * (0.85 + 0.05 * channel), taps


def spread_pa(channel):
    """A memoryless PA whose compression grows from channel to channel, so that even a fit of
    depth 1 tells every channel from its neighbours."""
    return 0.2 + 0.07 * channel, (1.0, 0.0, 0.0)


def white_loop(bench, amplifier=channel_pa):
    source = Source(bench.channels, SOURCE_LEN)
    for channel in range(bench.channels):
        source.set_channel(channel, white_signal(SOURCE_LEN, 500 + 17 * channel))
    loop = Loop(bench, source, DRIVE)
    for channel in range(bench.channels):
        drive, taps = amplifier(channel)
        loop.set_pa(channel, drive=drive, taps=taps)
    return loop


async def started(dut, amplifier=channel_pa):
    bench = Bench(dut)
    await bench.start()
    want = control.build_word(bench.channels, bench.order, bench.depth, bench.nodes)
    seen = await bench.read_reg("BUILD")
    assert seen == want, f"BUILD reads {seen:#x}, the bench expects {want:#x} ({os.environ.get('HDP_PARAMETERS')})"
    loop = white_loop(bench, amplifier)
    loop.start()
    await configure_channels(bench, LOOP_DELAY, SETTLE)
    # Firmware sets EP_PEAK to the 0.1 % CCDF amplitude of its signal. The uniform envelope of these
    # benches reaches 0.97 of full scale throughout, so no sample is left out of EP.
    await bench.write_reg("EP_PEAK", 0x8000)
    bench.log.info(f"build: {bench.channels} channels, order {bench.order}, depth {bench.depth}, "
                   f"{bench.nodes} nodes")
    return bench, loop


# INDEPENDENT FIT FROM THE CAPTURE MEMORIES
async def read_capture(bench, length):
    width = length + control.CAP_MARGIN
    ref = [await bench.read(control.WIN_REF + 4 * a) for a in range(width)]
    obs = [await bench.read(control.WIN_OBS + 4 * a) for a in range(width)]
    return obs_model.capture_memories(ref, obs)


async def aligned_stream(bench, length, win, depth):
    """(x_al, r_al, y~) of n = 1 - depth .. length - 1, with the replica at identity."""
    ref, obs = await read_capture(bench, length)
    corr_len = await bench.read_reg("ALIGN_CORR_LEN")
    min_peak = await bench.read_reg("ALIGN_MIN_PEAK")
    alignment = obs_model.align(ref, obs, length, corr_len, win, min_peak)
    assert alignment.status == obs_model.ST_OK, "the capture does not align in the observation model"
    bench.log.info(f"alignment from the capture: lag {alignment.lag}, fraction {alignment.mu}/256, "
                   f"gain {alignment.gain}")
    return obs_model.stream(ref, obs, ref, alignment, obs_model.STREAM_LEAD + 1 - depth, length + depth - 1)


def fit_problem(stream, length, order, depth):
    """Basis on y~ and the target r_al, in full-scale units, rows n = 0 .. length - 1."""
    rows = [obs_model.basis_row(sample[2], order) for sample in stream]
    psi = np.zeros((length, order * depth), dtype=complex)
    for n in range(length):
        for k in range(order):
            for m in range(depth):
                part = rows[n - m + depth - 1][k]
                psi[n, k * depth + m] = complex(part[0], part[1]) / 32768.0
    target = np.array([complex(*sample[1]) for sample in stream[depth - 1:]]) / 32768.0
    return psi, target


def equilibrated_lstsq(psi, target, lam):
    """numpy.linalg.lstsq on the equilibrated basis with sqrt(lambda) rows, and the condition number."""
    scale = 1.0 / np.sqrt(np.real(np.sum(np.abs(psi) ** 2, axis=0)))
    scaled = psi * scale
    count = psi.shape[1]
    stacked = np.vstack([scaled, np.sqrt(lam) * np.eye(count)])
    z = np.linalg.lstsq(stacked, np.concatenate([target, np.zeros(count)]), rcond=None)[0]
    return z * scale, np.linalg.cond(scaled.conj().T @ scaled)


def error_power(stream, depth):
    """EP from the exact lane sums: re of LANE_EP drops two bits per sample."""
    numerator = denominator = 0
    for x, _, y in stream[depth - 1:]:
        error_i, error_q = x[0] - y[0], x[1] - y[1]
        numerator += (error_i * error_i + error_q * error_q) >> 2
        denominator += x[0] * x[0] + x[1] * x[1]
    return 4.0 * numerator / denominator


async def read_coefficients(bench, channel, offset, count):
    base = control.WIN_COEF + control.WIN_COEF_STRIDE * channel + offset
    words = [await bench.read(base + 4 * w) for w in range(2 * count)]
    return [(words[2 * j], words[2 * j + 1]) for j in range(count)]


def as_complex(pairs):
    return np.array([complex(control.bits_f32(re), control.bits_f32(im)) for re, im in pairs])


def relative_error(got, want):
    return float(np.linalg.norm(got - want) / np.linalg.norm(want))


# COMMAND STEPS
async def step(bench, model, cmd, timeout_cycles=400000):
    record = await bench.run(cmd, timeout_cycles)
    outcome = Outcome()
    if cmd.op in (control.Op.SOLVE, control.Op.VERIFY):
        outcome.ep = await bench.ep(cmd.channel)
    expected = model.execute(cmd, outcome)
    assert record.status == expected, (f"ch{cmd.channel} {control.Op(cmd.op).name}: seen "
                                       f"{Status(record.status).name}, model {Status(expected).name}")
    return record


async def poly_round(bench, model, channel, length=CAPTURE_LEN):
    await step(bench, model, control.capture(channel, length))
    await step(bench, model, control.align(channel, ALIGN_WIN))
    await step(bench, model, control.solve(channel, LAMBDA_EXP))
    await step(bench, model, control.commit(channel))
    return await step(bench, model, control.verify(channel))


# LATENCY OF THE BUILD
# Port to port as the interface specification gives it: 126 cycles without cross terms (release 1.0),
# 127 with them, and never more than 128.
SPECIFIED_LATENCY = {False: 126, True: 127}


@cocotb.test()
async def build_latency(dut):
    """Identity traffic with gaps leaves every channel at the specified latency of the build."""
    bench, models = await prepared(dut)
    build = bench.build
    want = SPECIFIED_LATENCY[build.cross_terms > 0]
    assert build.latency == want <= 128, f"model latency {build.latency}, specified {want}"
    rng = np.random.default_rng(77)
    n = 600
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = gap_pattern(rng, n - TAIL, channel)
        stim.i[:, channel], stim.q[:, channel] = random_iq(rng, n, unique=True)
    rec = await bench.run(stim)
    assert check_channels(models, stim, rec, bench.dut._log) == 0
    for channel in range(bench.channels):
        hits = valid_latency(stim, rec, channel, want - 4, want + 4)
        assert hits == [want], f"ch{channel}: output valid pattern at shifts {hits}, specified {want}"


# ONE ILA ROUND
@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def ila_round(dut):
    """CAPTURE, ALIGN, SOLVE, COMMIT and VERIFY of one channel; the staged fit against lstsq."""
    bench, loop = await started(dut)
    model = ControlModel(bench.channels)
    channel = bench.channels - 1
    order, depth = bench.order, bench.depth
    count = order * depth
    await bench.cycles(2000)

    await step(bench, model, control.capture(channel, CAPTURE_LEN))
    await step(bench, model, control.align(channel, ALIGN_WIN))
    stream = await aligned_stream(bench, CAPTURE_LEN, ALIGN_WIN, depth)
    psi, target = fit_problem(stream, CAPTURE_LEN, order, depth)
    expected, condition = equilibrated_lstsq(psi, target, 2.0 ** -LAMBDA_EXP)
    expected_ep = error_power(stream, depth)

    start = bench.cycle
    await step(bench, model, control.solve(channel, LAMBDA_EXP))
    solve_cycles = bench.cycle - start
    staged = await read_coefficients(bench, channel, control.COEF_POLY_SHADOW, count)
    error = relative_error(as_complex(staged), expected)
    ep = await bench.ep(channel)
    bench.log.info(f"K M = {count}: condition {condition:.1f}, relative error {error:.2e}, "
                   f"EP {ep:.4e} (from the capture {expected_ep:.4e}), SOLVE within {solve_cycles} cycles")
    assert condition <= CONDITION_MAX, f"capture not well conditioned ({condition:.1f})"
    assert error <= LSTSQ_TOLERANCE, f"staged coefficients differ from lstsq by {error:.2e}"
    assert abs(ep - expected_ep) <= EP_TOLERANCE * expected_ep, f"EP {ep:.6e}, expected {expected_ep:.6e}"

    await step(bench, model, control.commit(channel))
    active = await read_coefficients(bench, channel, control.COEF_POLY_ACTIVE, count)
    assert active == staged, "the active copy after COMMIT is not the staged candidate"
    await step(bench, model, control.verify(channel))
    await step(bench, model, control.status(channel))
    seen = await bench.read_reg("SNAP_STATUS", channel)
    assert seen == model.chan[channel].snap_status, (
        f"SNAP_STATUS {control.decode_status(seen)}, model {control.decode_status(model.chan[channel].snap_status)}")
    loop.stop()


# ONE LMS ROUND
@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def lms_round(dut):
    """Polynomial rounds until convergence, then LMS, COMMIT and VERIFY; the table bit for bit."""
    bench, loop = await started(dut)
    model = ControlModel(bench.channels)
    channel = 0
    nodes = bench.nodes
    await bench.cycles(2000)

    for _ in range(POLY_ROUNDS_MAX):
        await poly_round(bench, model, channel, LMS_LEN)
        if model.chan[channel].converged:
            break
    live = control.decode_status(await bench.read_reg("STATUS", channel))
    assert live["converged"] == 1 and live["state"] == control.State.POLY, f"not converged: {live}"

    await step(bench, model, control.capture(channel, LMS_LEN))
    await step(bench, model, control.align(channel, ALIGN_WIN))
    stream = await aligned_stream(bench, LMS_LEN, ALIGN_WIN, 1)
    start_table = await read_coefficients(bench, channel, control.COEF_LUT_ACTIVE, nodes)

    cmd = control.lms(channel, LMS_MU_EXP, LMS_SWEEPS)
    start = bench.cycle
    record = await bench.run(cmd, 600000)
    lms_cycles = bench.cycle - start
    assert record.status == Status.OK, (f"LMS of a converged channel: seen {Status(record.status).name}, "
                                        f"expected OK")
    live = control.decode_status(await bench.read_reg("STATUS", channel))
    assert live["lut_staged"] == 1 and live["lease"] == 0, f"after LMS: {live}"

    expected = lms_reference.table_update([(x, y) for x, _, y in stream[:LMS_LEN]], nodes, LMS_MU_EXP,
                                          LMS_SWEEPS, start_table)
    staged = await read_coefficients(bench, channel, control.COEF_LUT_SHADOW, nodes)
    wrong = [k for k in range(nodes) if staged[k] != expected[k]]
    bench.log.info(f"LMS of {LMS_LEN} samples, {LMS_SWEEPS} sweeps within {lms_cycles} cycles; "
                   f"{len(wrong)} of {nodes} nodes differ from the reference")
    for k in wrong[:4]:
        bench.log.error(f"node {k}: staged {as_complex([staged[k]])[0]:.7f}, "
                        f"expected {as_complex([expected[k]])[0]:.7f}")
    assert not wrong, f"{len(wrong)} table nodes differ from the LMS reference"
    moved = float(np.max(np.abs(as_complex(expected) - as_complex(start_table))))
    bench.log.info(f"largest node change {moved:.3e}")
    assert moved > 0.0, "LMS left every node where it was, so the check proves nothing"

    record = await bench.run(control.commit(channel))
    assert record.status == Status.OK, f"COMMIT of the table: {record}"
    active = await read_coefficients(bench, channel, control.COEF_LUT_ACTIVE, nodes)
    assert active == staged, "the active table copy after COMMIT is not the staged candidate"
    live = control.decode_status(await bench.read_reg("STATUS", channel))
    assert live["state"] == control.State.TABLE and live["lut_staged"] == 0, f"after the table COMMIT: {live}"
    record = await bench.run(control.verify(channel))
    assert record.status in (Status.OK, Status.ROLLED_BACK), f"VERIFY of the table: {record}"
    loop.stop()


# EVERY CHANNEL AT ONCE
class GrantTrace:
    """orx_sel and orx_en at every falling edge, by bench cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.cycles = []
        self.select = []
        self.enable = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycles.append(self.bench.cycle)
            self.select.append(as_int(dut.orx_sel))
            self.enable.append(as_int(dut.orx_en))

    def intervals(self):
        """(channel, first cycle, last cycle) of every run with orx_en high and orx_sel constant."""
        runs = []
        for k, cycle in enumerate(self.cycles):
            if not self.enable[k]:
                continue
            if runs and runs[-1][0] == self.select[k] and runs[-1][2] == self.cycles[k - 1]:
                runs[-1][2] = cycle
            else:
                runs.append([self.select[k], cycle, cycle])
        return [tuple(run) for run in runs]


async def run_interleaved(bench, commands, limit=12, poll=64, timeout_cycles=3000000):
    """Pushes while the queue has room and pops every record; returns records with their windows.

    A record counted by the QUEUE_STATUS read at cycle t and not by the one before it (cycle t0)
    was written within (t0, t].
    """
    pending = list(commands)
    pushed = {}
    records = []
    previous = bench.cycle
    start = bench.cycle
    while pending or len(records) < len(commands):
        assert bench.cycle - start < timeout_cycles, f"{len(records)} of {len(commands)} records"
        queued, done, _ = await bench.queue_status()
        seen = bench.cycle
        for _ in range(done):
            record = await bench.pop()
            records.append((record, previous, seen))
        while pending and queued < limit:
            cmd = await bench.push(pending.pop(0))
            pushed[cmd.tag] = (cmd, bench.cycle)
            queued += 1
        previous = seen
        await bench.cycles(poll)
    return records, pushed


def grant_runs(loop, channel):
    """First loop cycle of every run of observation samples sent to the channel."""
    starts = []
    previous = False
    for cycle, (valid, tdest, _) in enumerate(loop.obs_sent):
        held = bool(valid) and tdest == channel
        if held and not previous:
            starts.append(cycle)
        previous = held
    return starts


def capture_start(loop, channel, first, last):
    """Loop cycle c0 of a trig=now capture whose switch to the channel falls within first .. last.

    orx_en and orx_sel change in the cycle after the job is accepted, and the window starts once
    SETTLE cycles have passed from there."""
    switches = [cycle for cycle in grant_runs(loop, channel) if first <= cycle <= last]
    if len(switches) != 1:
        return None
    return switches[0] + SETTLE


def captured_rows(loop, c0, length, depth):
    """Source rows of analysis index n = 1 - depth .. length - 1 of a capture starting at loop cycle c0."""
    return np.array([loop.input_index(c0 + obs_model.A0 + n - LAT_TAP) for n in range(1 - depth, length)])


def own_rows_fit(loop, channel, rows, order, depth):
    """First round of the float model on the captured rows of the channel's PA, with the PA output
    normalised by the least-squares gain of rows n = 0 .. L - 1, as the gain pass of ALIGN does. The loop
    adds no fraction of a sample and the white samples fill the whole band, so the fit is taken at zero
    delay."""
    path = loop.paths[channel].pa
    reference = lsq.IlaLoop(pa.PowerAmplifier(path.drive, path.taps).block, order, depth, 2.0 ** -LAMBDA_EXP,
                            len(rows) - depth + 1, fractional=False)
    source = np.roll(loop.source.x[:, channel], MODEL_MARGIN - rows[depth - 1])
    return reference.round(source, start=MODEL_MARGIN)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def all_channels_adapt(dut):
    """A round on every channel at once through the one observation path, each on its own PA."""
    bench, loop = await started(dut, spread_pa)
    n = bench.channels
    order, depth = bench.order, bench.depth
    await bench.write_reg("LEASE_TIMEOUT", LEASE_TIMEOUT)
    trace = GrantTrace(bench)
    await bench.cycles(2000)

    commands = []
    for make in (lambda c: control.capture(c, CAPTURE_LEN), lambda c: control.align(c, ALIGN_WIN),
                 lambda c: control.solve(c, LAMBDA_EXP), lambda c: control.commit(c), control.verify):
        commands += [make(c) for c in range(n)]
    records, pushed = await run_interleaved(bench, commands)
    trace.task.cancel()

    # Every command once, in channel order, all OK
    errors = []
    tags = [record.tag for record, _, _ in records]
    if sorted(tags) != sorted(pushed):
        errors.append(f"records for tags {sorted(tags)}, pushed {sorted(pushed)}")
    for record, _, _ in records:
        if record.status != Status.OK:
            errors.append(str(record))
    for c in range(n):
        order_seen = [record.tag for record, _, _ in records if record.channel == c]
        order_pushed = [cmd.tag for cmd in commands if cmd.channel == c]
        if order_seen != order_pushed:
            errors.append(f"ch{c} completed in order {order_seen}, pushed {order_pushed}")

    # Observation grant
    width = CAPTURE_LEN + control.CAP_MARGIN
    runs = trace.intervals()
    bench.log.info(f"{len(runs)} grant intervals: " + ", ".join(f"ch{c} {a}-{b}" for c, a, b in runs))
    for k, (select, enable) in enumerate(zip(trace.select, trace.enable)):
        if enable and select >= n:
            errors.append(f"cycle {trace.cycles[k]}: orx_sel {select} with {n} channels")
            break
    for valid, tdest, _ in loop.obs_sent:
        if valid and tdest >= n:
            errors.append(f"an observation sample tagged {tdest} was delivered")
            break
    captures = [(pushed[record.tag][0], pushed[record.tag][1], seen) for record, _, seen in records
                if record.op in (control.Op.CAPTURE, control.Op.VERIFY) and record.status == Status.OK]
    for cmd, first, last in captures:
        held = 0
        for c, a, b in runs:
            if c != cmd.channel:
                continue
            overlap = min(b, last) - max(a, first) + 1
            need = width + LOOP_DELAY + (SETTLE if a > first else 0)
            held = max(held, overlap if overlap >= need else 0)
        if not held:
            errors.append(f"{control.Op(cmd.op).name} ch{cmd.channel} (cycles {first} to {last}) completed "
                          f"without a grant of its channel long enough for the window")
    for c, a, b in runs:
        if not any(cmd.channel == c and first <= b and a <= last for cmd, first, last in captures):
            errors.append(f"grant of ch{c} in cycles {a} to {b} serves no capture of that channel")

    # Captured rows by the specified timing
    offset = bench.cycle - loop.cycle
    starts = {}
    previous_record = {}
    for record, written_after, seen in records:
        cmd, pushed_at = pushed[record.tag]
        first = max(pushed_at, previous_record.get(cmd.channel, pushed_at))
        if record.op in (control.Op.CAPTURE, control.Op.VERIFY) and record.status == Status.OK:
            starts[record.tag] = capture_start(loop, cmd.channel, first - offset, seen - offset)
        previous_record[cmd.channel] = written_after
    for record, _, _ in records:
        if record.tag in starts and starts[record.tag] is None:
            errors.append(f"{control.Op(record.op).name} ch{record.channel}: no single switch to the channel "
                          f"while the command ran")

    # Timing rule against the capture still held
    final = next((record for record, _, _ in reversed(records) if record.tag in starts), None)
    assert final is not None and starts[final.tag] is not None, "last capture not located; " + "; ".join(errors)
    since = starts[final.tag] - SETTLE
    _, read_back = await read_loop_capture(bench, loop, final.channel, CAPTURE_LEN, since=since)
    bench.log.info(f"{control.Op(final.op).name} ch{final.channel}: window read back from loop cycle {read_back}, "
                   f"specified timing gives {starts[final.tag]}")
    if read_back != starts[final.tag]:
        errors.append(f"capture of ch{final.channel} read back from loop cycle {read_back}, the specified "
                      f"timing gives {starts[final.tag]}")

    # Every channel on the fit of its own captured rows
    fits = {}
    for record, _, _ in records:
        if record.op == control.Op.CAPTURE and starts.get(record.tag) is not None:
            rows = captured_rows(loop, starts[record.tag], CAPTURE_LEN, depth)
            fits[record.channel] = own_rows_fit(loop, record.channel, rows, order, depth)
            bench.log.info(f"ch{record.channel}: capture from loop cycle {starts[record.tag]}, source rows "
                           f"{rows[depth - 1]} to {rows[-1]}")
    assert len(fits) == n, f"captured rows located for channels {sorted(fits)} only; " + "; ".join(errors)
    for c in range(n):
        live = control.decode_status(await bench.read_reg("STATUS", c))
        if live["state"] != control.State.POLY or live["round"] != 1:
            errors.append(f"ch{c} after its round: {live}")
        got = as_complex(await read_coefficients(bench, c, control.COEF_POLY_ACTIVE, order * depth))
        distance = [relative_error(got, fits[o]) for o in range(n)]
        nearest_other = min(distance[o] for o in range(n) if o != c)
        bench.log.info(f"ch{c}: fit {distance[c]:.2e} from the model on its own captured rows, "
                       f"{nearest_other:.4f} from the nearest other channel's")
        if distance[c] > OWN_FIT_MAX or nearest_other < OTHER_FIT_MARGIN * distance[c]:
            errors.append(f"ch{c}: fit {distance[c]:.4f} from its own model, {nearest_other:.4f} from another")
    assert not errors, "; ".join(errors)
    loop.stop()
