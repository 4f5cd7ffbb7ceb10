import cocotb
from cocotb.triggers import RisingEdge

from model import control, lms
from model.control import ControlModel, Outcome, Status
from tb_control import Bench
from tb_lms import coef_pairs, converge, expect, identity_errors, status_errors
from tb_loop import AdaptingChannel, configure_channels, qam_loop

CAPTURE_LEN = 256
ALIGN_WIN = 16
MU_EXP = 4
SWEEPS = 1
CONV_THRESHOLD = 1.0  # two kept rounds converge
VERIFY_MARGIN = 1024.0  # no rollback, which is not under test
PLIM_ENABLE = 1 << 8

# Cycles before an undisturbed LMS would complete at which the limit is enabled, one per channel. The
# limiter trips a few cycles after the write and the solver then stops, so the later ones fall into
# the table writes at the end of the job.
TRIP_LEADS = (16, 40, 64, 96, 128, 24, 56, 88)


async def completion_cycle(bench, cmd):
    """Push a command and return the cycles from its push to the completion interrupt."""
    await bench.write_reg("IRQ_STATUS", 1 << control.IRQ_COMPLETION)
    await bench.push(cmd)
    pushed = bench.cycle
    while not int(bench.dut.irq.value):
        await RisingEdge(bench.dut.clk)
    return bench.cycle - pushed


def describe_copy(seen, identity, result):
    if seen == identity:
        return "identity"
    if result != control.UNKNOWN and seen == [tuple(pair) for pair in result]:
        return "the whole result"
    if result == control.UNKNOWN:
        return "a table the model does not know"
    written = sum(1 for node, pair in enumerate(seen) if pair == tuple(result[node]))
    return f"{written} of {len(seen)} nodes of the result"


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def lms_trip_in_table_writes(dut):
    """An LMS into an identity shadow that a trip aborts. Aborted in the table writes, the shadow
    bank stays identity and its copy is unchanged. Aborted in the store writes, the bank holds the
    whole result and the copy is partly written, so some of its nodes hold the result and the rest
    hold whatever the store held before."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("CONV_THRESHOLD", control.f32_bits(CONV_THRESHOLD))
    await bench.write_reg("VERIFY_MARGIN", control.f32_bits(VERIFY_MARGIN))
    await bench.write_reg("IRQ_ENABLE", 1 << control.IRQ_COMPLETION)
    model = ControlModel(bench.channels, verify_margin=VERIFY_MARGIN, conv_threshold=CONV_THRESHOLD,
                         nodes=bench.nodes)
    errors = []
    seen_kinds = []

    for ch in range(bench.channels):
        chan = AdaptingChannel(bench, loop, model, ch)
        await converge(chan, CAPTURE_LEN, ALIGN_WIN)

        # Undisturbed LMS, committed, so that the shadow is the bank that reset left identity
        cmd = control.lms(ch, MU_EXP, SWEEPS)
        duration = await completion_cycle(bench, cmd)
        record = await bench.pop()
        assert record is not None and record.tag == cmd.tag, f"ch{ch} LMS record {record}"
        outcome = Outcome(ep=await bench.ep(ch), aligned=chan.aligned)
        assert record.status == model.execute(cmd, outcome) == Status.OK, f"ch{ch} LMS: {record}"
        await expect(chan, control.commit(ch), Status.OK)
        await expect(chan, control.verify(ch), Status.OK)
        assert model.table_copy(ch, active=False) == lms.identity_words(bench.nodes)

        # The same LMS again, with the limit enabled shortly before it would complete
        await expect(chan, control.capture(ch, CAPTURE_LEN), Status.OK)
        await expect(chan, control.align(ch, ALIGN_WIN), Status.OK)
        lead = TRIP_LEADS[ch % len(TRIP_LEADS)]
        await bench.write_reg("PLIM_THRESHOLD", 1, ch)
        cmd = control.lms(ch, MU_EXP, SWEEPS)
        await bench.push(cmd)
        await bench.cycles(duration - lead - 2)
        await bench.write_reg("PLIM_CONFIG", PLIM_ENABLE, ch)
        record = (await bench.collect(1, 200000, poll=8))[0]
        assert record.tag == cmd.tag, f"ch{ch} LMS record {record}"

        # A trip after the completion leaves a staged table, and the channel trips afterwards
        aborted = record.status == Status.FAULT
        outcome = Outcome(ep=await bench.ep(ch), aligned=chan.aligned, fault=aborted)
        expected = model.execute(cmd, outcome)
        if not aborted:
            model.trip(ch)
        if record.status != expected:
            errors.append(f"ch{ch} LMS tripped {lead} cycles before its end: {Status(record.status).name}, "
                          f"model {Status(expected).name}")
        errors += await status_errors(chan, f"ch{ch} after the trip")

        choices = model.table_choices(ch, active=False)
        seen = await coef_pairs(bench, ch, control.COEF_LUT_SHADOW, bench.nodes)
        if choices == control.UNKNOWN:
            errors.append(f"ch{ch}: the model cannot tell the shadow copy after the trip")
        else:
            choices = [[tuple(pair) for pair in choice] for choice in choices]
            kind = describe_copy(seen, [tuple(pair) for pair in lms.identity_words(bench.nodes)], choices[-1])
            seen_kinds.append((ch, lead, Status(record.status).name, kind))
            identity = [tuple(pair) for pair in lms.identity_words(bench.nodes)]
            result = choices[-1]
            written = [node for node, pair in enumerate(seen) if pair == result[node]]
            partly = aborted and 0 < len(written) < len(seen) and result != identity
            if seen not in choices and not partly:
                errors.append(f"ch{ch} trip {lead} cycles before the end: the shadow copy holds {kind}")

        # CLEAR returns both banks to identity
        await bench.write_reg("PLIM_CONFIG", 0, ch)
        await expect(chan, control.clear(ch), Status.OK)
        errors += await identity_errors(bench, ch, f"ch{ch} after CLEAR")
        errors += chan.errors

    bench.log.info(f"LMS trips (channel, lead, status, shadow copy): {seen_kinds}")
    loop.stop()
    assert not errors, "; ".join(errors)
