import copy

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import control, lms
from model.build import FRAC_ONE, LAT_TOTAL, STAGE_LUT, STAGE_POLY
from model.channel import ChannelModel
from model.control import At, Command, ControlModel, Op, Outcome, State, Status
from model.ingress import AT_NOW, AT_SAMPLE, Arm
from model.mag import envelope
from tb_control import Bench, check_records
from tb_lms import (
    coef_pairs,
    converge,
    describe,
    expect,
    identity_errors,
    lane,
    loop_edge,
    passthrough_errors,
    raw_access,
    realign,
    status_errors,
    table_errors,
    until_loop_cycle,
    wait_loop,
)
from tb_loop import AdaptingChannel, configure_channels, qam_loop, read_capture
from tb_sample import (
    STANDIN_KEY,
    TAIL,
    SampleBench,
    Stimulus,
    bank_read_check,
    check_channels,
    index_at,
    swap_monitor_check,
)
from tb_stimulus import gap_pattern, gaussian_iq, random_poly_table

SEED = 4711
CAPTURE_LEN = 256
ALIGN_WIN = 16
MU_EXP = 4  # the largest step allowed
SWEEPS = 2
CONV_THRESHOLD = 1.0  # every second kept round converges, so a directed test reaches LMS in two rounds
VERIFY_MARGIN = 1024.0  # no rollback: a refit from 256 samples can raise EP tenfold, and rollback is not under test
FULL_SCALE_POINTS = [(32767, 6500), (-6500, 32767), (-32767, -6500), (6500, -32767)]  # 1.02 of full scale
FULL_SCALE_PERIOD = 128
FULL_SCALE_BACKOFF_DB = 8.0  # keeps the runs out of PA saturation, where the delay search and fit degrade
SWAP_RESET_OFFSET = 100  # loop cycles after the tagged sample entered: select flipped, tag still in hdp_lut
DRIVE_STEP = 1.15  # PA drive after convergence in the bit-exact tests
PLIM_ENABLE = 1 << 8
LEASE_TIMEOUT = 2000


# BRING-UP

async def start(dut, full_scale_channel=None):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench, obo_db=FULL_SCALE_BACKOFF_DB if full_scale_channel is not None else 2.0)
    if full_scale_channel is not None:
        add_full_scale(loop, full_scale_channel % bench.channels)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("CONV_THRESHOLD", control.f32_bits(CONV_THRESHOLD))
    await bench.write_reg("VERIFY_MARGIN", control.f32_bits(VERIFY_MARGIN))
    model = ControlModel(bench.channels, verify_margin=VERIFY_MARGIN, conv_threshold=CONV_THRESHOLD, nodes=bench.nodes)
    return bench, loop, model


def add_full_scale(loop, channel):
    """Runs of four samples just beyond full scale every FULL_SCALE_PERIOD, so that every capture
    reaches node N-1 after the Farrow filter. Runs much louder than this, or single samples, drown the
    envelope correlation of the delay search and can give ALIGN_RANGE."""
    source = loop.source
    for first in range(60, source.length, FULL_SCALE_PERIOD):
        point = FULL_SCALE_POINTS[(first // FULL_SCALE_PERIOD) % len(FULL_SCALE_POINTS)]
        for row in range(first, first + 4):
            source.i[row, channel], source.q[row, channel] = point
    loop.words, loop.valid_words, loop.tdd_words = source.words()


async def adapt(chan, mu_exp, sweeps):
    record, _ = await chan.lms(mu_exp, sweeps)
    assert record.status == Status.OK, f"ch{chan.ch} LMS: {record}"
    return await coef_pairs(chan.bench, chan.ch, control.COEF_LUT_SHADOW, chan.bench.nodes)


# SAMPLE PATH WITH THE ADAPTED TABLE

def first_cycle_with_index(stim, channel, index):
    return int(np.nonzero(stim.valid[:, channel])[0][index])


async def sample_path_check(chan, table_words, rng, full_scale=False):
    """Bit-exact output with the LMS-written gain table active, under random gaps.

    The loop stops and a stimulus of known samples runs. The polynomial tables of the converged channel
    come from the solver and are not known bit for bit, so the stand-in writes a known polynomial into
    the shadow bank and swaps it in first. The sequencer then commits the table candidate at a sample
    index, and the model applies the fixed-point conversion of the read-back floats from that sample on.
    Every loop sample is valid, so the next sample index is the loop cycle count."""
    bench, loop, ch = chan.bench, chan.loop, chan.ch
    dut = bench.dut
    channels = bench.channels
    loop.stop()
    base_index = loop.cycle

    sample_bench = SampleBench(dut)
    sample_bench.idle_tables()
    sample_bench.idle_arms()
    cycles = 3000
    quiet = LAT_TOTAL + 20
    stim = Stimulus(cycles, channels)
    for c in range(channels):
        stim.valid[quiet:cycles - TAIL, c] = gap_pattern(rng, cycles - TAIL - quiet, 1 if c == ch else c)
        stim.i[:, c], stim.q[:, c] = gaussian_iq(rng, cycles, 0.2 * 32768)
    if full_scale:
        for k, cycle in enumerate(range(quiet + 7, cycles - TAIL, 23)):
            stim.i[cycle, ch], stim.q[cycle, ch] = FULL_SCALE_POINTS[k % len(FULL_SCALE_POINTS)]

    written = stim.table(quiet + 10, ch, STAGE_POLY, random_poly_table(rng, bench.depth, spread=0.1))
    poly_index = index_at(stim, ch, written + 40)
    stim.arm(written + 2, ch, AT_SAMPLE, lut=False, poly=True, sample=(base_index + poly_index) % (1 << 32))
    poly_cycle = first_cycle_with_index(stim, ch, poly_index)
    release = poly_cycle + 10
    lut_index = index_at(stim, ch, release + 800)
    lut_cycle = first_cycle_with_index(stim, ch, lut_index)

    # The model counts sample indices from the start of the stimulus, and the design already holds the
    # table in its shadow bank, so only the model is given the write
    model_stim = copy.deepcopy(stim)
    model_stim.events = [(written + 2, ch, "arm", Arm(at=AT_SAMPLE, lut=False, poly=True, sample=poly_index))
                         if event[2] == "arm" else event for event in model_stim.events]
    model_stim.table(0, ch, STAGE_LUT, [lms.table_nodes(table_words)])
    model_stim.arm(release + 5, ch, AT_SAMPLE, lut=True, poly=False, sample=lut_index)

    seen = {}

    async def firmware():
        for _ in range(release + 1):
            await FallingEdge(dut.clk)
        dut.tb_standin.value = 0
        cmd = control.commit(ch, At.SAMPLE, (base_index + lut_index) % (1 << 32))
        seen["commit"] = (cmd, await bench.run(cmd, 20000))

    dut.tb_standin.value = STANDIN_KEY
    helper = cocotb.start_soon(firmware())
    rec = await sample_bench.run(stim)
    await helper
    dut.tb_standin.value = 0

    errors = []
    cmd, record = seen["commit"]
    modelled = chan.model.execute(cmd)
    if record.status != modelled:
        errors.append(f"COMMIT at sample {cmd.param:#x}: {record}, model {Status(modelled).name}")

    models = [ChannelModel(sample_bench.build) for _ in range(channels)]
    masks = []
    for c in range(channels):
        mask = np.zeros(cycles, dtype=bool)
        mask[:LAT_TOTAL + 2] = True  # loop samples in flight when the stimulus started
        if c == ch:
            mask[:poly_cycle + LAT_TOTAL] = True  # the solver's polynomial is active until the stand-in swap
        masks.append(mask)
    if check_channels(models, model_stim, rec, bench.log, "adapted table ", masks):
        errors.append("tx_out differs from the model with the adapted table active")
    if bank_read_check(models, rec, bench.log, model_stim):
        errors.append("a sample read another bank than the model")
    if swap_monitor_check(models, rec, bench.log, model_stim):
        errors.append("tag or swap pulses away from the model's cycles")
    tags = [cycle for cycle, lut, _ in models[ch].last.swaps if lut]
    if tags != [lut_cycle]:
        errors.append(f"model tags the table swap at {tags}, the stimulus puts index {lut_index} at {lut_cycle}")
    compared = int(models[ch].last.valid[lut_cycle + LAT_TOTAL:].sum())
    adapted = stim.valid[:, ch].astype(bool) & (np.arange(cycles) >= lut_cycle)
    _, frac = envelope(stim.i[adapted, ch], stim.q[adapted, ch], bench.nodes)
    last_node = int(np.count_nonzero(frac == FRAC_ONE))
    bench.log.info(f"ch{ch}: {compared} valid outputs compared on the adapted table, {last_node} of them on node N-1")
    return errors, last_node


# REFUSALS

async def batch(bench, model, commands):
    pushed = [await bench.push(cmd) for cmd in commands]
    expected = {cmd.tag: model.execute(cmd) for cmd in pushed}
    records = await bench.collect(len(pushed), 40000, poll=16)
    check_records(records, pushed, expected)
    return [expected[cmd.tag] for cmd in pushed]


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_refusals(dut):
    """Every refusal of LMS, and the check order wherever two of them apply."""
    bench, loop, model = await start(dut)
    n = bench.channels
    ch = 1 % n
    other = (ch + 1) % n
    chan = AdaptingChannel(bench, loop, model, ch)
    other_chan = AdaptingChannel(bench, loop, model, other)
    await bench.write_reg("LEASE_TIMEOUT", LEASE_TIMEOUT)
    errors = []

    # IDLE: field ranges, unused bits, BAD_CHANNEL before BAD_COMMAND
    bad = [control.lms(ch, stage=stage) for stage in (0, 2, 3)]
    bad += [control.lms(ch, mu_exp=mu) for mu in (0, 1, 3, 32, 63)]
    bad += [control.lms(ch, sweeps=0), Command(Op.LMS, ch, 0, 1 | 9 << 8, 0x100)]
    foreign = [control.lms(n, mu_exp=0), Command(Op.LMS, 15, 0, 0, 0)]
    in_range = [control.lms(ch, mu_exp=4, sweeps=1), control.lms(ch, mu_exp=31, sweeps=255),
                Command(Op.LMS, ch, 0, 1 | 0xFC | 9 << 8 | 0xC000, 0xFFFFFF01), control.lms(ch)]
    statuses = await batch(bench, model, bad + foreign)
    assert statuses == [Status.BAD_COMMAND] * len(bad) + [Status.BAD_CHANNEL] * len(foreign), statuses
    statuses = await batch(bench, model, in_range)
    assert statuses == [Status.NOT_CONVERGED] * len(in_range), statuses

    # POLY before convergence: with a stale capture, then with a polynomial candidate staged
    for cmd in (control.capture(ch, CAPTURE_LEN), control.align(ch, ALIGN_WIN), control.solve(ch), control.commit(ch)):
        await expect(chan, cmd, Status.OK)
    await expect(chan, control.lms(ch), Status.NOT_CONVERGED)
    for cmd in (control.capture(ch, CAPTURE_LEN), control.align(ch, ALIGN_WIN), control.solve(ch)):
        await expect(chan, cmd, Status.OK)
    await expect(chan, control.lms(ch), Status.NOT_CONVERGED)
    errors += await status_errors(chan, "polynomial staged, not converged")
    await expect(chan, control.commit(ch), Status.OK)
    await expect(chan, control.verify(ch), Status.OK)
    live = await bench.channel_status(ch)
    assert live["state"] == State.POLY and live["converged"], live

    # Converged: NOT_ALIGNED, then STATE alone and before NO_CAPTURE
    await expect(chan, control.capture(ch, CAPTURE_LEN), Status.OK)
    await expect(chan, control.lms(ch), Status.NOT_ALIGNED)
    await expect(chan, control.align(ch, ALIGN_WIN), Status.OK)
    await expect(chan, control.solve(ch), Status.OK)
    await expect(chan, control.lms(ch), Status.STATE)
    errors += await status_errors(chan, "LMS refused with a polynomial candidate staged")
    await expect(other_chan, control.capture(other, CAPTURE_LEN), Status.OK)
    await expect(chan, control.lms(ch), Status.STATE)
    await expect(other_chan, control.clear(other), Status.OK)

    # NOT_ALIGNED before STALE_CAPTURE, STALE_CAPTURE, then NO_CAPTURE once the lease has timed out
    await expect(chan, control.capture(ch, CAPTURE_LEN), Status.OK)
    await expect(chan, control.commit(ch), Status.OK)
    await expect(chan, control.lms(ch), Status.NOT_ALIGNED)
    await expect(chan, control.align(ch, ALIGN_WIN), Status.OK)
    await expect(chan, control.lms(ch), Status.STALE_CAPTURE)
    errors += await status_errors(chan, "after STALE_CAPTURE")
    await expect(other_chan, control.capture(other, CAPTURE_LEN), Status.OK)
    await expect(chan, control.lms(ch), Status.NO_CAPTURE)
    errors += await status_errors(chan, "after NO_CAPTURE")

    # FAULT, with BAD_CHANNEL and BAD_COMMAND ahead of it; after CLEAR the channel is IDLE again
    await bench.write_reg("PLIM_THRESHOLD", 1, ch)
    await bench.write_reg("PLIM_CONFIG", PLIM_ENABLE, ch)
    await bench.cycles(2000)
    model.trip(ch)
    errors += await status_errors(chan, "after the trip")
    statuses = await batch(bench, model, [control.lms(ch), control.lms(ch, mu_exp=0), control.lms(ch, stage=2),
                                          control.lms(8 + ch, mu_exp=0), control.lms(ch, sweeps=255)])
    expected = [Status.FAULT, Status.BAD_COMMAND, Status.BAD_COMMAND, Status.BAD_CHANNEL, Status.FAULT]
    assert statuses == expected, statuses
    await bench.write_reg("PLIM_CONFIG", 0, ch)
    await expect(chan, control.clear(ch), Status.OK)
    await expect(chan, control.lms(ch), Status.NOT_CONVERGED)
    errors += await status_errors(chan, "after CLEAR")
    loop.stop()
    assert not errors, "; ".join(errors)


# TABLE READBACK AND THE SAMPLE PATH

async def adapted_table_run(dut, full_scale):
    bench, loop, model = await start(dut, full_scale_channel=2 if full_scale else None)
    ch = 2 % bench.channels
    chan = AdaptingChannel(bench, loop, model, ch)
    rng = np.random.default_rng(SEED + int(full_scale))
    errors = []

    await converge(chan, CAPTURE_LEN, ALIGN_WIN)

    # More compression than the polynomial was fitted for, so that the table has something to learn
    loop.set_pa(ch, drive=loop.paths[ch].pa.drive * DRIVE_STEP)
    await expect(chan, control.capture(ch, CAPTURE_LEN), Status.OK)
    await expect(chan, control.align(ch, ALIGN_WIN), Status.OK)
    errors += await table_errors(chan, "before LMS")
    staged = await adapt(chan, MU_EXP, SWEEPS)
    errors += await status_errors(chan, "after LMS")
    if all(pair == (control.f32_bits(1.0), 0) for pair in staged):
        errors.append("LMS left every node at unity, so the table was not exercised")

    # SOLVE is refused while the table candidate is staged, and the candidate stays
    await expect(chan, control.solve(ch), Status.STATE)
    errors += await status_errors(chan, "after SOLVE with a table candidate staged")
    errors += await table_errors(chan, "after SOLVE with a table candidate staged")

    found, last_node = await sample_path_check(chan, staged, rng, full_scale)
    errors += found
    errors += await table_errors(chan, "after the table COMMIT")
    errors += await status_errors(chan, "after the table COMMIT")

    await expect(chan, control.clear(ch), Status.OK)
    errors += await table_errors(chan, "after CLEAR")
    errors += await identity_errors(bench, ch, "after CLEAR")
    errors += await status_errors(chan, "after CLEAR")
    return bench, staged, last_node, errors + chan.errors


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_table_readback(dut):
    """The staged table equals the model bit for bit in both copies, before and after COMMIT, and the
    sample path with it active equals the model, with the swap on the commit's sample index."""
    _, _, _, errors = await adapted_table_run(dut, full_scale=False)
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_full_scale_last_node(dut):
    """A capture with samples beyond full scale updates node N-1, and the sample path reads it."""
    bench, staged, last_node, errors = await adapted_table_run(dut, full_scale=True)
    last = staged[bench.nodes - 1]
    bench.log.info(f"node N-1 after LMS: {describe([last])}")
    if last == (control.f32_bits(1.0), 0):
        errors.append("node N-1 was not updated by a capture that reaches full scale")
    if last_node == 0:
        errors.append("no sample read node N-1 of the adapted gain table")
    assert not errors, "; ".join(errors)


# TRACKING AND CLEAR

@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_tracking_and_clear(dut):
    """Two kept table rounds reach TRACKING; CLEAR there gives identity at once, IDLE and round 0."""
    bench, loop, model = await start(dut)
    ch = 3 % bench.channels
    chan = AdaptingChannel(bench, loop, model, ch)
    errors = []

    await converge(chan, CAPTURE_LEN, ALIGN_WIN)
    for number in range(1, 3):
        await adapt(chan, MU_EXP, 1)
        await expect(chan, control.commit(ch), Status.OK)
        errors += await table_errors(chan, f"table round {number} after COMMIT")
        await expect(chan, control.verify(ch), Status.OK)
        errors += await status_errors(chan, f"table round {number}")
        await realign(chan, ALIGN_WIN)
        bench.log.info(f"table round {number}: {await bench.channel_status(ch)}, EP {await bench.ep(ch):.4e}")
    assert model.chan[ch].state == State.TRACKING, f"model state {model.chan[ch].state!r} after two table rounds"
    await expect(chan, control.solve(ch), Status.STATE)

    await bench.push(control.clear(ch))
    record = (await bench.collect(1, 20000, poll=2))[0]
    cleared = loop.cycle
    if record.status != model.execute(control.clear(ch)):
        errors.append(f"CLEAR {record}")
    errors += await status_errors(chan, "after CLEAR in TRACKING")
    if await bench.read_reg("EP", ch) != 0:
        errors.append("EP not zero after CLEAR")
    errors += await identity_errors(bench, ch, "after CLEAR in TRACKING")
    await wait_loop(bench, loop, cleared + LAT_TOTAL + 1600)
    errors += passthrough_errors(loop, ch, cleared, cleared + 1500, "after CLEAR")
    loop.stop()
    errors += chan.errors
    assert not errors, "; ".join(errors)


# RESET DURING A TABLE SWAP

@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_reset_during_table_swap(dut):
    """Reset while the tag of a table COMMIT is inside the gain-table stage, after the select flipped."""
    bench, loop, model = await start(dut)
    ch = 0
    chan = AdaptingChannel(bench, loop, model, ch)
    errors = []

    await converge(chan, CAPTURE_LEN, ALIGN_WIN)
    await adapt(chan, MU_EXP, 1)
    target = loop.cycle + 1500
    await bench.push(control.commit(ch, At.SAMPLE, target))

    # A two-cycle reset from SWAP_RESET_OFFSET cycles after the tagged sample, then an APB read whose
    # setup phase falls in the first cycle after the edge that samples rst_n high
    reset_at = target + SWAP_RESET_OFFSET
    await until_loop_cycle(loop, reset_at - 1)
    flipped = int(dut.tb_lut_active.value) >> ch & 1
    await loop_edge(loop)
    dut.rst_n.value = 0
    await loop_edge(loop)
    released = await loop_edge(loop)
    dut.rst_n.value = 1
    first_accepted = released + 1
    ident, ident_error = await raw_access(dut, control.GLOBAL["ID"].offset)
    model.reset()
    bench.regs.reset()
    if not flipped:
        errors.append(f"the table select had not flipped {SWAP_RESET_OFFSET - 1} cycles after the tagged sample")
    if (ident, ident_error) != (control.ID_VALUE, 0):
        errors.append(f"ID read in the first cycle after reset: {ident:#x}, PSLVERR {ident_error}")

    selects = (int(dut.tb_lut_active.value), int(dut.tb_poly_active.value))
    if selects != (0, 0):
        errors.append(f"bank selects after reset {selects}")
    queued, done, _ = await bench.queue_status()
    if (queued, done) != (0, 0) or await bench.pop() is not None:
        errors.append(f"after reset: queue {queued}, records {done}")
    for c in range(bench.channels):
        errors += await status_errors(AdaptingChannel(bench, loop, model, c), "after reset")
        errors += await identity_errors(bench, c, "after reset")

    # Both banks of both stages are identity: a swap by the stand-in keeps the samples passing
    await wait_loop(bench, loop, first_accepted + 600)
    SampleBench(dut).idle_tables()
    await FallingEdge(dut.clk)
    dut.tb_arm_at.value = AT_NOW << (2 * ch)
    dut.tb_arm_sample.value = 0
    dut.tb_arm_lut.value = 1 << ch
    dut.tb_arm_poly.value = 1 << ch
    dut.tb_disarm.value = 0
    dut.tb_clear.value = 0
    dut.tb_standin.value = STANDIN_KEY
    await FallingEdge(dut.clk)
    dut.tb_arm.value = 1 << ch
    swapped_at = loop.cycle
    await FallingEdge(dut.clk)
    dut.tb_arm.value = 0
    await bench.cycles(4)
    dut.tb_standin.value = 0
    await wait_loop(bench, loop, swapped_at + LAT_TOTAL + 800)
    selects = (int(dut.tb_lut_active.value) >> ch & 1, int(dut.tb_poly_active.value) >> ch & 1)
    if selects != (1, 1):
        errors.append(f"the stand-in swap after reset left the selects at {selects}")
    loop.stop()

    quiet = [k for k in range(reset_at + 2, first_accepted + LAT_TOTAL) if lane(loop.tx_raw[k], ch)]
    if quiet:
        errors.append(f"tx_out not zero in {len(quiet)} cycles after the reset edge, first at loop cycle {quiet[0]}")
    errors += passthrough_errors(loop, ch, first_accepted, swapped_at + 700, "after reset")
    assert not errors, "; ".join(errors + chan.errors)


# LMS MEETING OTHER COMMANDS

def window_probes(channel, other):
    coef = control.WIN_COEF + control.WIN_COEF_STRIDE * channel
    other_coef = control.WIN_COEF + control.WIN_COEF_STRIDE * other
    return [("reference capture read", control.WIN_REF, False),
            ("observation capture read", control.WIN_OBS + 4 * 10, False),
            ("own table shadow read", coef + control.COEF_LUT_SHADOW, False),
            ("other polynomial read", other_coef + control.COEF_POLY_ACTIVE, False),
            ("capture write", control.WIN_REF + 8, True)]


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def test_lms_meets_commands(dut):
    """Windows refused during LMS, another channel's CAPTURE waiting for the lease, and a trip during LMS."""
    bench, loop, model = await start(dut)
    ch = 0
    other = 1 % bench.channels
    chan = AdaptingChannel(bench, loop, model, ch)
    other_chan = AdaptingChannel(bench, loop, model, other)
    errors = []

    await converge(chan, CAPTURE_LEN, ALIGN_WIN)

    # A CAPTURE of another channel behind the LMS, and window accesses while LMS runs
    job = await bench.push(control.lms(ch, MU_EXP, 4))
    waiting = await bench.push(control.capture(other, CAPTURE_LEN))
    await bench.cycles(1500)
    for name, addr, write in window_probes(ch, other):
        data, error = await raw_access(dut, addr, write, 0x12345678)
        if (0 if write else data, error) != (0, 1):
            errors.append(f"{name} during LMS: data {data:#x}, PSLVERR {error}")
    own = await bench.channel_status(ch)
    theirs = await bench.channel_status(other)
    if not own["lease"] or theirs["lease"] or theirs["valid_capture"]:
        errors.append(f"during LMS: ch{ch} {own}, ch{other} {theirs}")
    records = await bench.collect(2, 200000, poll=16)
    if [r.tag for r in records] != [job.tag, waiting.tag]:
        errors.append(f"records {[str(r) for r in records]}: the CAPTURE of ch{other} did not wait for the LMS")
    outcome = Outcome(ep=await bench.ep(ch), aligned=chan.aligned)
    expected = {job.tag: model.execute(job, outcome)}
    expected[waiting.tag] = model.execute(waiting)
    check_records(records, [job, waiting], expected)
    errors += await table_errors(chan, "LMS with a CAPTURE of another channel waiting")
    errors += await status_errors(chan, "after LMS")
    errors += await status_errors(other_chan, "after the waiting CAPTURE")

    # A trip during LMS ends it with FAULT, and the waiting CAPTURE runs once the solver has stopped
    await expect(other_chan, control.clear(other), Status.OK)
    await expect(chan, control.capture(ch, CAPTURE_LEN), Status.OK)
    await expect(chan, control.align(ch, ALIGN_WIN), Status.OK)
    job = await bench.push(control.lms(ch, MU_EXP, 8))
    waiting = await bench.push(control.capture(other, CAPTURE_LEN))
    await bench.cycles(3000)
    await bench.write_reg("PLIM_THRESHOLD", 1, ch)
    await bench.write_reg("PLIM_CONFIG", PLIM_ENABLE, ch)
    tripped = loop.cycle
    records = await bench.collect(2, 200000, poll=8)
    if [r.tag for r in records] != [job.tag, waiting.tag]:
        errors.append(f"records {[str(r) for r in records]}: the CAPTURE of ch{other} did not wait for the "
                      f"aborted LMS")
    expected = {job.tag: model.execute(job, Outcome(fault=True))}
    expected[waiting.tag] = model.execute(waiting)
    check_records(records, [job, waiting], expected)
    errors += await status_errors(chan, "after the trip during LMS")
    errors += await status_errors(other_chan, "after the CAPTURE behind the aborted LMS")
    try:
        await read_capture(bench, loop, other, CAPTURE_LEN, since=tripped)
    except AssertionError as error:
        errors.append(f"capture of ch{other} after the trip: {error}")

    await bench.write_reg("PLIM_CONFIG", 0, ch)
    await expect(chan, control.clear(ch), Status.OK)
    errors += await identity_errors(bench, ch, "after CLEAR of the tripped channel")
    errors += await status_errors(chan, "after CLEAR of the tripped channel")
    loop.stop()
    assert not errors + chan.errors, "; ".join(errors + chan.errors)
