import cocotb

from model import control
from model.control import At, Command, ControlModel, Op
from tb_control import Bench, check_records


async def run_batch(bench, model, commands):
    pushed = [await bench.push(cmd) for cmd in commands]
    expected = {cmd.tag: model.execute(cmd) for cmd in pushed}
    records = await bench.collect(len(pushed), timeout_cycles=100000)
    check_records(records, pushed, expected)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def bad_channel_every_command(dut):
    """Every opcode, valid or not, with every channel field above the build refused with BAD_CHANNEL."""
    bench = Bench(dut)
    await bench.start()
    model = ControlModel(bench.channels)

    # Fields are valid, so only the channel can refuse them
    valid = [control.capture(0, 1024), control.align(0, 64), control.solve(0), control.lms(0),
             control.commit(0, At.SAMPLE, 100), control.verify(0), control.status(0), control.clear(0)]
    commands = []
    for channel in range(bench.channels, 16):
        for template in valid:
            commands.append(Command(template.op, channel, 0, template.arg, template.param))
        commands.append(Command(Op.NOP, channel))
    for first in range(0, len(commands), 12):
        await run_batch(bench, model, commands[first:first + 12])

    # The channels that are built still answer afterwards
    await run_batch(bench, model, [control.status(channel) for channel in range(bench.channels)])
