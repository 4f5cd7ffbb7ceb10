import cocotb

from model import control
from model.control import ControlModel, Outcome, Status
from tb_control import Bench
from tb_loop import AdaptingChannel, start_loop

CAPTURE_LEN = 512
WIN = 8  # the loop delay is programmed exactly

# Every pivot of the equilibrated matrix is at most 1 + lambda, so a threshold of 2.0 makes any capture
# SINGULAR. A convergence threshold of 1.0 passes every test that runs, so the converged flag tells
# whether a test ran at all.
ALWAYS_SINGULAR = 2.0
ALWAYS_CLOSE = 1.0
KEEP_MARGIN = 8.0
ROLLBACK_MARGIN = -0.99


class Steps:
    """Commands of one loop channel, each record and STATUS snapshot against the model."""

    def __init__(self, bench, chan):
        self.bench = bench
        self.chan = chan
        self.ch = chan.ch
        self.model = chan.model

    async def run(self, cmd, singular=False, expect=None):
        record = await self.chan.step(cmd, Outcome(singular=singular))
        await self.chan.check_status()
        if expect is not None:
            assert record.status == expect, (f"ch{self.ch} {control.Op(cmd.op).name}: {Status(record.status).name}, "
                                             f"the case needs {expect.name}")
        return record

    async def fit(self, singular=False, expect=None):
        await self.run(control.capture(self.ch, CAPTURE_LEN, trig_tdd=True), expect=Status.OK)
        await self.run(control.align(self.ch, WIN), expect=Status.OK)
        return await self.run(control.solve(self.ch), singular, expect)

    async def set_float(self, name, value):
        await self.bench.write_reg(name, control.f32_bits(value))
        if name == "VERIFY_MARGIN":
            self.model.verify_margin = value

    async def poly_copies(self):
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch
        words = {}
        for name, offset in (("active", control.COEF_POLY_ACTIVE), ("shadow", control.COEF_POLY_SHADOW)):
            words[name] = [await self.bench.read(base + offset + 4 * w)
                           for w in range(2 * self.bench.order * self.bench.depth)]
        return words


@cocotb.test(timeout_time=1200, timeout_unit="ms")
async def singular_after_verified_commit(dut):
    """A SOLVE that keeps the unverified commit and then ends SINGULAR records that commit's EP without a
    convergence test; with a rise, the rollback comes first and nothing is solved."""
    bench = Bench(dut)
    loop = await start_loop(bench)
    ch = 1 % bench.channels
    model = ControlModel(bench.channels, nodes=bench.nodes, conv_threshold=ALWAYS_CLOSE)
    chan = AdaptingChannel(bench, loop, model, ch)
    steps = Steps(bench, chan)
    c = model.chan[ch]
    await bench.write_reg("CONV_THRESHOLD", control.f32_bits(ALWAYS_CLOSE))

    # Version 1 kept by VERIFY, version 2 committed and unverified
    await steps.fit(expect=Status.OK)
    await steps.run(control.commit(ch), expect=Status.OK)
    await steps.run(control.verify(ch), expect=Status.OK)
    await steps.fit(expect=Status.OK)
    await steps.run(control.commit(ch), expect=Status.OK)
    assert c.unverified and c.round == 2 and not c.converged, f"model after the second commit: {c}"

    # SOLVE keeps version 2, records its EP and ends SINGULAR
    await steps.set_float("SINGULAR_THRESHOLD", ALWAYS_SINGULAR)
    await steps.set_float("VERIFY_MARGIN", KEEP_MARGIN)
    before = await steps.poly_copies()
    await steps.fit(singular=True, expect=Status.SINGULAR)
    after = await steps.poly_copies()
    errors = list(chan.errors)
    for name in before:
        if before[name] != after[name]:
            errors.append(f"the SINGULAR SOLVE changed the polynomial {name} copy")
    if 2 not in c.kept_eps or c.converged or c.unverified:
        errors.append(f"model after the SINGULAR SOLVE: EPs {c.kept_eps}, converged {c.converged}")

    # VERIFY finds the commit verified and version 2 measured, so it neither rolls back nor tests
    await steps.run(control.verify(ch), expect=Status.OK)
    status = await bench.channel_status(ch)
    if status["converged"] or status["round"] != 2:
        errors.append(f"after VERIFY: round {status['round']}, converged {status['converged']}")

    # Version 3 fitted and committed, then a SOLVE whose rise test rolls it back before any solve
    await steps.set_float("SINGULAR_THRESHOLD", control.bits_f32(control.GLOBAL["SINGULAR_THRESHOLD"].reset))
    await steps.fit(expect=Status.OK)
    await steps.run(control.commit(ch), expect=Status.OK)
    await steps.set_float("SINGULAR_THRESHOLD", ALWAYS_SINGULAR)
    await steps.set_float("VERIFY_MARGIN", ROLLBACK_MARGIN)
    await steps.fit(singular=True, expect=Status.ROLLED_BACK)
    status = await bench.channel_status(ch)
    if status["round"] != 2 or status["poly_staged"]:
        errors.append(f"after the rollback: round {status['round']}, polynomial staged {status['poly_staged']}")
    rolled = await steps.poly_copies()
    if rolled["active"] != after["active"]:
        errors.append("the active polynomial copy after the rollback is not version 2")
    bench.log.info(f"kept EPs {c.kept_eps}, converged {c.converged}, round {c.round}")
    loop.stop()
    assert not errors, "; ".join(errors)
