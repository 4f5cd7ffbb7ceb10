import cocotb
import numpy as np

from model import control
from model.build import STAGE_POLY
from model.channel import ChannelModel
from model.control import ControlModel, Op, Outcome, Status
from model.ingress import AT_SAMPLE
from tb_control import Bench
from tb_loop import configure_channels, qam_loop
from tb_sample import TAIL, SampleBench, Stimulus, cfg_forced, check_channels, swap_monitor_check
from tb_stimulus import gaussian_iq, quantize_gain

SEED = 7331
CAPTURE_LEN = 1024
DRIFT = 1.3  # drive scale of the PA after the drift, deeper into compression
EP_AGREEMENT = 4.0  # two captures of one version on one PA


# VERIFY AFTER PA DRIFT
class Steps:
    """Commands of one channel against the control model, with EP read from the channel."""

    def __init__(self, bench, model, channel):
        self.bench = bench
        self.model = model
        self.ch = channel
        self.errors = []

    async def step(self, cmd):
        record = await self.bench.run(cmd, 400000)
        outcome = Outcome()
        if cmd.op in (Op.SOLVE, Op.VERIFY, Op.LMS):
            outcome.ep = await self.bench.ep(self.ch)
        expected = self.model.execute(cmd, outcome)
        if record.status != expected:
            self.errors.append(f"{Op(cmd.op).name}: {Status(record.status).name}, model {Status(expected).name}")
        return record, outcome.ep

    async def round(self):
        await self.step(control.capture(self.ch, CAPTURE_LEN, trig_tdd=True))
        await self.step(control.align(self.ch, 64))
        _, fitted = await self.step(control.solve(self.ch))
        await self.step(control.commit(self.ch))
        record, verified = await self.step(control.verify(self.ch))
        return record, fitted, verified


@cocotb.test(timeout_time=900, timeout_unit="ms")
async def verify_after_pa_drift(dut):
    """A round fitted after the PA compressed more is kept by its VERIFY, because its baseline is
    the EP of its own capture and not the lower EP verified before the drift."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    model = ControlModel(bench.channels)
    ch = 3 % bench.channels
    steps = Steps(bench, model, ch)
    await bench.cycles(3000)

    eps = []
    for _ in range(2):
        record, fitted, verified = await steps.round()
        eps.append((fitted, verified))
        bench.log.info("before the drift: fitted from EP %.3e, verified at %.3e (%s)", fitted, verified,
                       Status(record.status).name)

    loop.set_pa(ch, drive=loop.paths[ch].pa.drive * DRIFT)
    await bench.cycles(2000)
    record, fitted, verified = await steps.round()
    bench.log.info("after the drift: fitted from EP %.3e, verified at %.3e (%s)", fitted, verified,
                   Status(record.status).name)
    loop.stop()

    errors = steps.errors
    # The SOLVE of the second round measured the first version on the same PA as its VERIFY did
    kept = eps[0][1]
    again = eps[1][0]
    if not kept / EP_AGREEMENT <= again <= kept * EP_AGREEMENT:
        errors.append(f"SOLVE measured EP {again:.3e} for the version that VERIFY measured at {kept:.3e}")
    low = eps[-1][1]
    if not verified > model.rise_limit(low):
        errors.append(f"the drift does not discriminate: EP {verified:.3e} within the margin of {low:.3e}")
    if record.status != Status.OK:
        errors.append(f"VERIFY after the drift: {Status(record.status).name}")
    live = control.decode_status(await bench.read_reg("STATUS", ch))
    if live["state"] != control.State.POLY or live["round"] != 3:
        errors.append(f"STATUS after the drift round {live}")
    if live != control.decode_status(model.chan[ch].status_word(model.buffer)) and not errors:
        errors.append(f"STATUS {live}, model {control.decode_status(model.chan[ch].status_word(model.buffer))}")
    assert not errors, "; ".join(errors)


# POLYNOMIAL COMMIT RIGHT AFTER RESET
class RewriteBench(SampleBench):
    """Sample bench that also drives a single table word for the rewrite event."""

    def _ops(self, stim):
        ops = super()._ops(stim)
        for cycle, channel, kind, payload in stim.events:
            if kind == "rewrite":
                stage, table = payload
                gain_i, gain_q = table[0][0]
                ops.setdefault(cycle, []).append(self._table_word(channel, stage, 0, 0, int(gain_i), int(gain_q)))
        return ops


def memory_table(depth):
    """Strong delayed taps, so that the history of the first samples shows in every output."""
    r = np.linspace(0.0, 1.0, 64)
    table = [quantize_gain(0.8 + 0.1j * r)]
    for tap in range(1, depth):
        table.append(quantize_gain(np.full(64, (0.45 - 0.3j) / tap)))
    return table


@cocotb.test()
async def poly_commit_after_reset(dut):
    """A polynomial committed on the first or second valid sample after a one-cycle reset, into a
    shadow bank that still holds a whole table from before the reset and got one word after it.
    The bank must stay identity, so neither the stale table nor the samples lost in the reset show."""
    bench = RewriteBench(dut)
    await bench.start()
    await bench.release_reset()
    models = [ChannelModel(bench.build, cfg_resets=not cfg_forced()) for _ in range(bench.channels)]
    rng = np.random.default_rng(SEED)
    build = bench.build
    table = memory_table(build.memory_depth)

    resets = (1400, 2000)
    n = 2700
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = 1
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 12000)

    # The bank that is the shadow after every reset holds the table before the first reset. One word
    # written after a reset leaves it identity, because a bank leaves identity only once every node
    # of every tap has been written since the reset.
    cycle = 2
    for channel in range(bench.channels):
        cycle = stim.table(cycle, channel, STAGE_POLY, table)
    for number, reset in enumerate(resets):
        stim.rst_n[reset] = 0
        for channel in range(bench.channels):
            stim.arm(reset + 1, channel, AT_SAMPLE, lut=False, poly=True, sample=(channel + number) % 2)
            stim.events.append((reset + 2 + channel, channel, "rewrite", (STAGE_POLY, table)))
    rec = await bench.run(stim)

    errors = []
    if check_channels(models, stim, rec, dut._log):
        errors.append("outputs differ from the model")
    if swap_monitor_check(models, rec, dut._log, stim):
        errors.append("swap pulses differ from the model")
    for channel, model in enumerate(models):
        tagged = [c for c, _, poly in model.last.swaps if poly]
        if len(tagged) != len(resets):
            errors.append(f"ch{channel}: tags on {tagged}")
    assert not errors, "; ".join(errors)
