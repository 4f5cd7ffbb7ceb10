import cocotb

from model import control
from model.build import LAT_TOTAL
from model.control import At, ControlModel, Op, Status
from tb_control import Bench, read_script, snapshot_fields
from tb_loop import AdaptingChannel, input_word, start_loop

SWAP_SLACK = 4
SCRIPT = "bringup_ch2.txt"


async def run_line(bench, loop, chan, line):
    """One script command through the channel's harness, its status against the model."""
    cmd = line.cmd
    if cmd.op == Op.COMMIT:
        return await chan.commit(cmd=cmd, next_index=loop.cycle)
    record = await chan.step(cmd, timeout_cycles=600000)
    if cmd.op == Op.LMS and record.status == Status.OK:
        await chan.check_tables(f"line {line.number}", cmd.arg >> 8 & 0x3F, cmd.param & 0xFF)
    return record


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def test_bring_up(dut):
    """The bring-up of the requirements, read from its script, every status against the model."""
    lines = read_script(SCRIPT)
    channels = {line.cmd.channel for line in lines}
    assert len(channels) == 1, f"{SCRIPT} names channels {sorted(channels)}"
    ch = channels.pop()

    bench = Bench(dut)
    loop = await start_loop(bench)
    assert bench.channels > ch, f"the bring-up needs channel {ch}"
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, ch)

    # Script
    errors = []
    swaps = []
    for line in lines:
        record = await run_line(bench, loop, chan, line)
        bench.log.info(f"line {line.number}: {line.text}: {Status(record.status).name}")
        cmd = line.cmd
        if cmd.op == Op.COMMIT and cmd.arg & 3 == At.SAMPLE and record.status == Status.OK:
            swaps.append(cmd.param)
        if cmd.op != Op.STATUS:
            continue

        # Read-back of STATUS
        await chan.check_status()
        word = await bench.read_reg("SNAP_STATUS", ch)
        ep = control.bits_f32(await bench.read_reg("SNAP_EP", ch))
        state = model.chan[ch]
        seen = snapshot_fields(word, ep)
        expected = snapshot_fields(state.snap_status, state.snap_ep)
        for name in line.readback:
            bench.log.info(f"line {line.number}: {name} {seen[name]}, model {expected[name]}")
            if seen[name] != expected[name]:
                errors.append(f"line {line.number}: {name} {seen[name]}, model {expected[name]}")

    # The first output that leaves the identity channel changed must be the tagged sample. Every
    # valid sample counts, so the sample index is the loop cycle.
    for first in swaps:
        changed = [k for k in range(first - 400, first + 100)
                   if loop.tx_raw[k + LAT_TOTAL] >> (32 * ch) & 0xFFFFFFFF != input_word(loop, ch, k)]
        if not changed or not first <= changed[0] < first + SWAP_SLACK:
            errors.append(f"first changed output from sample {changed[0] if changed else None}, COMMIT at {first}")
    errors += chan.errors
    loop.stop()
    assert not errors, "; ".join(errors)
