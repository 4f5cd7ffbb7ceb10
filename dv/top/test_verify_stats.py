import cocotb
import numpy as np

from model import control, pa, verify_stats
from model.control import ControlModel, Op, Outcome, Status
from model.verify_stats import Decision
from tb_control import Bench
from tb_loop import LOOP_DELAY, configure_channels, qam_loop
from tb_verify_trace import CaptureTracer, RefitTrace

CAPTURE_LEN = 1024
ALIGN_WINDOW = 64
GOOD_LAMBDA = 20
# SOLVE with lambda 2^-8 shrinks every coefficient of the equilibrated fit, so the bank under-corrects
# the PA. On the loop PA the model puts its long-run EP well over three times that of the converged bank.
WORSE_LAMBDA = 8
WORSE_EP_RATIO = 3.0
CONVERGE_ROUNDS = 6
SETTLE_CYCLES = 9000
SHORT_TRIALS = 3


class VerifyTrials:
    """Rounds of one channel on the closed-loop PA, with the control model checking every status."""

    def __init__(self, bench, loop, channel):
        self.bench = bench
        self.loop = loop
        self.ch = channel
        self.model = ControlModel(bench.channels)
        self.count = bench.order * bench.depth
        path = loop.paths[channel].pa
        self.amplifier = pa.PowerAmplifier(path.drive, path.taps)
        self.source = loop.source.x[:, channel]
        self.trace = None
        self.candidate = None

    async def step(self, cmd):
        record = await self.bench.run(cmd, 400000)
        outcome = Outcome()
        ep = None
        if cmd.op in (Op.SOLVE, Op.VERIFY):
            ep = await self.bench.ep(self.ch)
            outcome.ep = ep
        expected = self.model.execute(cmd, outcome)
        assert record.status == expected, (f"ch{self.ch} {Op(cmd.op).name}: seen {Status(record.status).name}, "
                                           f"model {Status(expected).name}")
        if self.trace is not None:
            self.trace.after(cmd, ep)
        return record.status, ep

    async def fit(self, lambda_exp=GOOD_LAMBDA, length=CAPTURE_LEN):
        await self.step(control.capture(self.ch, length, trig_tdd=True))
        await self.step(control.align(self.ch, ALIGN_WINDOW))
        return await self.step(control.solve(self.ch, lambda_exp))

    async def round(self, lambda_exp=GOOD_LAMBDA):
        """CAPTURE, ALIGN, SOLVE, COMMIT and VERIFY; returns the VERIFY status, baseline and EP."""
        status, baseline, ep, _ = await self.measured_round(lambda_exp, CAPTURE_LEN, measure=False)
        return status, baseline, ep

    async def measured_round(self, lambda_exp=GOOD_LAMBDA, length=CAPTURE_LEN, measure=True):
        """As round, with the model's long-run EP of the committed bank when measure is set."""
        status, baseline = await self.fit(lambda_exp, length)
        assert status == Status.OK, f"SOLVE lambda 2^-{lambda_exp}: {Status(status).name}"
        await self.step(control.commit(self.ch))
        self.candidate = await self.active_coefs() if measure else None
        model_ep = self.long_run_ep(self.candidate) if measure else None
        status, ep = await self.step(control.verify(self.ch))
        self.log(status, baseline, ep)
        return status, baseline, ep, model_ep

    def log(self, status, baseline, ep):
        self.bench.log.info(f"VERIFY {Status(status).name}, baseline {baseline:.3e}, EP {ep:.3e}, "
                            f"ratio {ep / baseline:.2f}")

    async def converge(self, lambda_exp=GOOD_LAMBDA):
        for number in range(CONVERGE_ROUNDS):
            await self.round(lambda_exp)
            live = await self.bench.channel_status(self.ch)
            if live["converged"]:
                self.bench.log.info(f"converged after {number + 1} rounds, EP {await self.bench.ep(self.ch):.3e}")
                return
        raise AssertionError(f"ch{self.ch} not converged after {CONVERGE_ROUNDS} rounds")

    async def active_coefs(self):
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch + control.COEF_POLY_ACTIVE
        words = [await self.bench.read(base + 4 * w) for w in range(2 * self.count)]
        values = [control.bits_f32(w) for w in words]
        return np.array(values[0::2]) + 1j * np.array(values[1::2])

    def long_run_ep(self, coefs):
        return verify_stats.long_run_ep(self.source, self.amplifier, coefs, self.bench.order, self.bench.depth)

    def threshold(self, reference_ep):
        return verify_stats.threshold_ratio(reference_ep, self.model.verify_margin, self.model.verify_floor)


async def start(dut):
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    while loop.cycle < SETTLE_CYCLES:
        await bench.cycles(64)
    return bench, loop


def summary(name, results):
    ratios = np.array([ep / baseline for _, baseline, ep in results])
    rolled = sum(1 for status, _, _ in results if status == Status.ROLLED_BACK)
    listed = ", ".join(f"{r:.2f}" for r in ratios)
    return rolled, (f"{name}: {rolled} of {len(results)} rolled back, EP ratio VERIFY/baseline min {ratios.min():.2f} "
                    f"median {np.median(ratios):.2f} max {ratios.max():.2f} ({listed})")


async def refit_trials(dut, trials, lambda_exp=GOOD_LAMBDA, length=CAPTURE_LEN, converge_lambda=GOOD_LAMBDA,
                       traces=None):
    """Refits of a channel converged on 1,024-sample rounds, on an unchanged PA, each committed and verified.

    Every decision carries the model's long-run EP of the refit over the bank it replaced, which is the
    last kept bank. Given a list as traces, every refit is also traced through both of its captures and
    the trace of each is appended to it."""
    bench, loop = await start(dut)
    chan = VerifyTrials(bench, loop, 1 % bench.channels)
    if traces is not None:
        chan.trace = RefitTrace(CaptureTracer(bench, loop, chan.ch), LOOP_DELAY, ALIGN_WINDOW, length)
    await chan.converge(converge_lambda)
    converged = await chan.active_coefs()
    kept_ep = chan.long_run_ep(converged)
    if traces is not None:
        chan.trace.kept = converged
    decisions = []
    for number in range(trials):
        status, baseline, ep, model_ep = await chan.measured_round(lambda_exp, length)
        decision = Decision(status == Status.ROLLED_BACK, baseline, ep, model_ep / kept_ep, chan.threshold(kept_ep))
        bench.log.info(f"refit {number + 1}: {decision.text()}")
        if traces is not None:
            traces.append(chan.trace.refit(number + 1, decision, chan.candidate))
        decisions.append(decision)
        if not decision.rolled_back:
            kept_ep = model_ep
    loop.stop()
    return decisions


async def good_bank_trials(dut, trials):
    decisions = await refit_trials(dut, trials)
    results = [(Status.ROLLED_BACK if d.rolled_back else Status.OK, d.baseline, d.ep) for d in decisions]
    rolled, text = summary("refits on an unchanged PA", results)

    # Model view of every refit
    text += ("; model long-run EP of each refit over the bank it replaced: "
             + ", ".join(f"{d.model_ratio:.2f}" for d in decisions))
    dut._log.info(text)
    return rolled, text


def accuracy_summary(name, decisions):
    """Agreements with the long run, and the line that reports them."""
    agreed = sum(d.agrees for d in decisions)
    rolled = sum(d.rolled_back for d in decisions)
    borderline = sum(d.borderline for d in decisions)
    ratios = ", ".join(f"{d.model_ratio:.2f}{'R' if d.rolled_back else ''}" for d in decisions)
    return agreed, (f"{name}: {rolled} of {len(decisions)} rolled back, {agreed} agree with the long run "
                    f"({borderline} borderline), threshold {decisions[0].threshold:.3f}, long-run ratios "
                    f"({ratios}, R rolled back)")


async def worse_bank_trials(dut, trials):
    """Banks solved with heavy regularisation, committed over a converged bank and verified."""
    bench, loop = await start(dut)
    chan = VerifyTrials(bench, loop, 1 % bench.channels)
    await chan.converge()
    good_ep = chan.long_run_ep(await chan.active_coefs())
    results = []
    model_ratios = []
    for _ in range(trials):
        status, baseline = await chan.fit(WORSE_LAMBDA)
        assert status == Status.OK, f"SOLVE lambda 2^-{WORSE_LAMBDA}: {Status(status).name}"
        await chan.step(control.commit(chan.ch))
        model_ratios.append(chan.long_run_ep(await chan.active_coefs()) / good_ep)
        status, ep = await chan.step(control.verify(chan.ch))
        chan.log(status, baseline, ep)
        results.append((status, baseline, ep))
        if status != Status.ROLLED_BACK:
            await chan.converge()
            good_ep = chan.long_run_ep(await chan.active_coefs())
    rolled, text = summary("worse bank", results)
    bench.log.info(text)
    bench.log.info(f"model long-run EP of the good bank {good_ep:.3e}, of each worse bank over it: "
                   + ", ".join(f"{r:.1f}" for r in model_ratios))
    assert min(model_ratios) >= WORSE_EP_RATIO, f"a worse bank is only {min(model_ratios):.1f} times the good one"
    loop.stop()
    return rolled, text


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def verify_keeps_good_bank(dut):
    rolled, text = await good_bank_trials(dut, SHORT_TRIALS)
    assert rolled == 0, text


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def verify_rolls_back_worse_bank(dut):
    rolled, text = await worse_bank_trials(dut, SHORT_TRIALS)
    assert rolled == SHORT_TRIALS, text
