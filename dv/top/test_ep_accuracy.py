import logging
import os

from model.build import simulated_build

# The observation model reads the build's cross terms at import, and they move the analysis start
os.environ.setdefault("OBS_CROSS_TERMS", str(simulated_build().cross_terms))

import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from scipy.optimize import minimize_scalar  # noqa: E402

from model import control, lsq  # noqa: E402
from model.control import ControlModel, Op, Outcome, Status  # noqa: E402
from tb_control import Bench  # noqa: E402
from tb_loop import LAT_TAP, LAT_TAP_TO_OUT, LOOP_DELAY, configure_channels, qam_loop  # noqa: E402
from unit.obs import obs_model  # noqa: E402

CAPTURE_LEN = 1024
WIDTH = CAPTURE_LEN + control.CAP_MARGIN
WIN = 8  # the loop delay is exact, and a narrow search keeps every VERIFY short
ROUNDS = 2
TRIALS = 20
WORSE_TRIALS = 10
SEED = 4242
GAP_MAX = 4096  # random wait before each VERIFY, so that the captures do not follow the source period
WORSE_RATIO = 3.0  # long-run EP of the worse case over the steady one, at least
WORSE_DRIVE = 1.035
PROBE_WORDS = 64  # words of each memory compared with the loop records after every VERIFY
CORR_LEN = control.GLOBAL["ALIGN_CORR_LEN"].reset
MIN_PEAK = control.GLOBAL["ALIGN_MIN_PEAK"].reset
EP_MODEL_TOLERANCE = 1e-4  # binary32 sums and the seeded reciprocal of the EP program
ALIGN_SHARE_MAX = 0.25  # EP added by delay, Farrow and gain estimates, over the best EP of a capture
CONTENT_STRIDE = 64
RISE_SETTINGS = ((0.25, 0.0), (1.0, 0.0), (2.0, 0.0), (3.0, 0.0), (3.5, 0.0), (0.25, 1e-5), (0.25, 2e-5),
                 (0.25, 3e-5), (1.0, 1e-5), (1.0, 2e-5), (0.5, 2e-6), (1.0, 2e-6))
PEAK_PROBABILITY = 1e-3  # the CCDF point at which the PA is driven to its backoff
PEAK_GUARD = 2  # samples left out on each side of a peak
EP_PEAK = control.GLOBAL["EP_PEAK"].reset


def sign_extend_obs(word):
    i = word & 0x3FFF
    q = word >> 14 & 0x3FFF
    return (q | (0xC000 if q & 0x2000 else 0)) << 16 | (i | (0xC000 if i & 0x2000 else 0))


def as_complex(words, full_scale):
    pairs = [obs_model.unpack_word(w) for w in words]
    return np.array([complex(i, q) for i, q in pairs]) / full_scale


def kept(samples, peak=EP_PEAK):
    """Samples that the EP lane sums: none of n - 2 .. n + 2 has |x_al|^2 above EP_PEAK^2."""
    power = np.array([x[0] ** 2 + x[1] ** 2 for x, _, _ in samples], dtype=np.int64)
    if peak >= 1 << 15:
        return np.ones(len(power), dtype=bool)
    above = (power > peak * peak).astype(np.int64)
    near = np.convolve(above, np.ones(2 * PEAK_GUARD + 1, dtype=np.int64))[PEAK_GUARD:PEAK_GUARD + len(power)]
    return near == 0


def lane_ep(samples, keep):
    """EP as the EP lane sums it, with each squared error floored to a multiple of four."""
    error = sum(((x[0] - y[0]) ** 2 + (x[1] - y[1]) ** 2) >> 2 for (x, _, y), k in zip(samples, keep) if k)
    power = sum(x[0] ** 2 + x[1] ** 2 for (x, _, _), k in zip(samples, keep) if k)
    return 4 * error / power


def fitted_ep(x, y):
    """EP after the least-squares complex gain of y onto x."""
    return lsq.error_power(x, y * lsq.normalise(x, y))


class Truth:
    """The loop's own signals: the periodic source shifted by any delay, and the PA output records."""

    def __init__(self, loop, channel):
        self.loop = loop
        self.ch = channel
        self.path = loop.paths[channel]
        self.x = loop.source.x[:, channel]
        self.spectrum = np.fft.fft(self.x)
        self.freq = np.fft.fftfreq(len(self.x))

    def shifted(self, tau):
        """Source delayed by tau samples, band-limited and exact because the source is periodic."""
        return np.fft.ifft(self.spectrum * np.exp(-2j * np.pi * self.freq * tau))

    def rows(self, tap_cycle, count):
        return np.array([self.loop.input_index(tap_cycle + a - LAT_TAP) for a in range(count)])

    def observation(self, tap_cycle, count):
        """Observation without the converter, in ADC full-scale units, for taps from tap_cycle on."""
        out = self.loop.pa_output(self.ch, tap_cycle + LAT_TAP_TO_OUT, tap_cycle + LAT_TAP_TO_OUT + count)
        return out * self.path.gain * self.path.adc_scale

    def best(self, rows, y):
        """Least EP over delay and gain, and the delay that gives it."""
        found = minimize_scalar(lambda tau: fitted_ep(self.shifted(tau)[rows], y), bounds=(-1.0, 1.0),
                                method="bounded", options={"xatol": 1e-5})
        return found.fun, found.x


class Channel:
    def __init__(self, bench, loop, channel):
        self.bench = bench
        self.loop = loop
        self.ch = channel
        self.model = ControlModel(bench.channels)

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
        return ep

    async def locate(self, since):
        """Loop cycle of reference word 0 of the buffer, and a check of both memories against the loop."""
        bench = self.bench
        head = [await bench.read(control.WIN_REF + 4 * a) for a in range(16)]
        c0 = None
        for cycle in range(since, self.loop.cycle):
            if all(self.loop.reference_tap(self.ch, cycle + a) == head[a] for a in range(16)):
                c0 = cycle
                break
        assert c0 is not None, "reference memory matches no run of the reference tap"
        for a in np.linspace(0, WIDTH - 1, PROBE_WORDS).astype(int):
            ref = await bench.read(control.WIN_REF + 4 * int(a))
            obs = await bench.read(control.WIN_OBS + 4 * int(a))
            assert ref == self.loop.reference_tap(self.ch, c0 + a), f"reference word {a}"
            assert obs == sign_extend_obs(self.loop.obs_sent[c0 + a + LOOP_DELAY][2]), f"observation word {a}"
        return c0

    def memories(self, c0):
        ref = [self.loop.reference_tap(self.ch, c0 + a) for a in range(WIDTH)]
        obs = [sign_extend_obs(self.loop.obs_sent[c0 + a + LOOP_DELAY][2]) for a in range(WIDTH)]
        return ref, obs


def analyse(truth, c0, ref_words, obs_words, block_ep):
    """Independent EP of one capture and its shares."""
    ref, obs = obs_model.capture_memories(ref_words, obs_words)
    alignment = obs_model.align(ref, obs, CAPTURE_LEN, CORR_LEN, WIN, MIN_PEAK, EP_PEAK)
    assert alignment.status == obs_model.ST_OK, f"model alignment status {alignment.status}"
    samples = obs_model.stream(ref, obs, ref, alignment, obs_model.STREAM_LEAD, CAPTURE_LEN)
    x_al = np.array([complex(*s[0]) for s in samples])
    y_al = np.array([complex(*s[2]) for s in samples])
    keep = kept(samples)
    model_ep = lane_ep(samples, keep)
    aligned_ep = lsq.error_power(x_al[keep], y_al[keep])

    n = np.arange(CAPTURE_LEN) + obs_model.A0
    rows = truth.rows(c0, WIDTH)[n]
    y_adc = as_complex(obs_words, 8192.0)[n + alignment.lag]
    y_true = truth.observation(c0, WIDTH)[n + alignment.lag]
    best, tau = truth.best(rows[keep], y_adc[keep])
    at_mu = fitted_ep(truth.shifted(alignment.mu / 256)[rows][keep], y_adc[keep])
    farrow = fitted_ep(x_al[keep], y_adc[keep])
    clean, _ = truth.best(rows[keep], y_true[keep])
    return {
        "block": block_ep, "model": model_ep, "best": best, "clean": clean, "lag": alignment.lag,
        "mu": alignment.mu, "coarse": alignment.coarse, "tau": tau * 256,
        "delay": at_mu - best, "farrow": farrow - at_mu, "gain": aligned_ep - farrow,
        "lane": model_ep - aligned_ep, "converter": best - clean,
    }


def content(truth, first, last, length):
    """Best EP of every window of the PA output record between two tap cycles, at the delay of the
    whole record, over all samples and without the samples near the source's largest peaks."""
    span = last - first
    rows = truth.rows(first, span)
    y = truth.observation(first, span)
    _, tau = truth.best(rows, y)
    x = truth.shifted(tau)[rows]
    peak = np.abs(x) > np.quantile(np.abs(truth.x), 1.0 - PEAK_PROBABILITY)
    near = np.convolve(peak, np.ones(2 * PEAK_GUARD + 1), mode="same") > 0
    plain, masked = [], []
    for s in range(0, span - length, CONTENT_STRIDE):
        window = slice(s, s + length)
        plain.append(fitted_ep(x[window], y[window]))
        keep = ~near[window]
        masked.append(fitted_ep(x[window][keep], y[window][keep]))
    keep = ~near
    return np.array(plain), np.array(masked), fitted_ep(x, y), fitted_ep(x[keep], y[keep])


def describe(values):
    v = np.asarray(values)
    q = np.quantile(v, [0.05, 0.5, 0.95])
    return (f"mean {v.mean():.3e} min {v.min():.3e} p5 {q[0]:.3e} median {q[1]:.3e} p95 {q[2]:.3e} "
            f"max {v.max():.3e} max/min {v.max() / v.min():.2f}")


async def trials(chan, truth, count, log, rng):
    results = []
    for number in range(count):
        await chan.bench.cycles(int(rng.integers(0, GAP_MAX)))
        since = chan.loop.cycle
        ep = await chan.step(control.verify(chan.ch))
        c0 = await chan.locate(since)
        result = analyse(truth, c0, *chan.memories(c0), ep)
        result["cycle"] = c0
        results.append(result)
        log.info(f"VERIFY {number}: EP {ep:.3e}, model {result['model']:.3e}, best {result['best']:.3e} at "
                 f"{result['tau']:.2f}/256, mu {result['mu']} (coarse {result['coarse']}), shares delay "
                 f"{result['delay']:.2e} Farrow {result['farrow']:.2e} gain {result['gain']:.2e} EP lane "
                 f"{result['lane']:.2e} converter {result['converter']:.2e}")
    return results


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def ep_spread_steady_bank(dut):
    """EP of one bank on the closed-loop PA over repeated VERIFYs, against an independent EP of the
    same captures, and split into delay, Farrow, gain, converter and capture-content shares."""
    bench = Bench(dut)
    await bench.start()
    logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    ch = 2 % bench.channels
    chan = Channel(bench, loop, ch)
    truth = Truth(loop, ch)
    log = bench.log
    errors = []

    # BRING-UP
    # Every SOLVE measures the EP of the active bank with the same pass as VERIFY, so each is
    # checked against the model on its own capture.
    while loop.cycle < 3000:
        await bench.cycles(64)
    for number in range(ROUNDS):
        since = loop.cycle
        await chan.step(control.capture(ch, CAPTURE_LEN, trig_tdd=True))
        await chan.step(control.align(ch, WIN))
        ep = await chan.step(control.solve(ch))
        c0 = await chan.locate(since)
        result = analyse(truth, c0, *chan.memories(c0), ep)
        log.info(f"round {number + 1}: SOLVE EP {ep:.3e}, model {result['model']:.3e}, mu {result['mu']}")
        if abs(ep - result["model"]) > EP_MODEL_TOLERANCE * result["model"]:
            errors.append(f"round {number + 1}: SOLVE EP {ep:.4e}, model {result['model']:.4e}")
        await chan.step(control.commit(ch))
        await chan.step(control.verify(ch))

    # STEADY BANK
    first = loop.cycle
    rng = np.random.default_rng(SEED)
    steady = await trials(chan, truth, TRIALS, log, rng)
    last = loop.cycle
    windows, masked, long_run, masked_long_run = content(truth, first, last - LAT_TAP_TO_OUT - 300, CAPTURE_LEN)
    long_windows, long_masked, _, _ = content(truth, first, last - LAT_TAP_TO_OUT - 300, control.CAP_LEN_MAX)

    # WORSE PA UNDER THE SAME BANK
    # A slightly stronger drive compresses the peaks more than the bank corrects. A change of the
    # memory taps would not do, because the least-squares gain and delay absorb most of it.
    drive = loop.paths[ch].pa.drive
    loop.set_pa(ch, drive=drive * WORSE_DRIVE)
    await bench.cycles(500)
    first_worse = loop.cycle
    worse_results = await trials(chan, truth, WORSE_TRIALS, log, rng)
    worse_windows, worse_masked, worse_long_run, worse_masked_long_run = content(
        truth, first_worse, loop.cycle - LAT_TAP_TO_OUT - 300, CAPTURE_LEN)
    worse_long_windows, _, _, _ = content(truth, first_worse, loop.cycle - LAT_TAP_TO_OUT - 300,
                                          control.CAP_LEN_MAX)
    loop.set_pa(ch, drive=drive)
    loop.stop()

    # FIGURES
    def column(results, key):
        return np.array([r[key] for r in results])

    block = column(steady, "block")
    best = column(steady, "best")
    log.info(f"steady bank, {TRIALS} VERIFYs of {CAPTURE_LEN} samples")
    log.info(f"  block EP        {describe(block)}")
    log.info(f"  best EP         {describe(best)}")
    log.info(f"  without ADC     {describe(column(steady, 'clean'))}")
    for key in ("delay", "farrow", "gain", "lane", "converter"):
        share = column(steady, key)
        log.info(f"  {key:9s} share mean {share.mean():.2e} max {share.max():.2e}, "
                 f"{np.mean(share / best):.3f} of the best EP")
    for key in ("mu", "coarse"):
        offset = column(steady, key) - column(steady, "tau")
        log.info(f"  {key} - best delay (1/256): {np.round(offset, 2).tolist()}")
    log.info(f"  long-run EP {long_run:.3e}, windows of {CAPTURE_LEN}: {describe(windows)}")
    log.info(f"  windows of {control.CAP_LEN_MAX}: {describe(long_windows)}")
    log.info(f"  without peaks: long-run EP {masked_long_run:.3e}, windows of {CAPTURE_LEN}: {describe(masked)}")
    log.info(f"  without peaks, windows of {control.CAP_LEN_MAX}: {describe(long_masked)}")
    worse_block = column(worse_results, "block")
    log.info(f"worse PA, long-run EP {worse_long_run:.3e} ({worse_long_run / long_run:.2f} times), "
             f"{WORSE_TRIALS} VERIFYs: {describe(worse_block)}")
    log.info(f"  windows of {CAPTURE_LEN}: {describe(worse_windows)}")
    log.info(f"  without peaks: long-run EP {worse_masked_long_run:.3e} "
             f"({worse_masked_long_run / masked_long_run:.2f} times), windows: {describe(worse_masked)}")
    # Rise test on windows that do not overlap, as a baseline and a VERIFY on different captures
    cases = (("all samples", CAPTURE_LEN, windows, worse_windows),
             (f"all samples, {control.CAP_LEN_MAX}", control.CAP_LEN_MAX, long_windows, worse_long_windows),
             ("without peaks", CAPTURE_LEN, masked, worse_masked))
    for name, length, good, bad in cases:
        apart = np.abs(np.subtract.outer(np.arange(len(good)), np.arange(len(good)))) >= length // CONTENT_STRIDE
        ratio = (good[:, None] / good[None, :])[apart]
        cross = (bad[:, None] / good[None, :]).ravel()
        log.info(f"  window ratios, {name}: steady over steady p95 {np.quantile(ratio, 0.95):.2f} max "
                 f"{ratio.max():.2f}, worse over steady p5 {np.quantile(cross, 0.05):.2f} median "
                 f"{np.median(cross):.2f}")
        for margin, floor in RISE_SETTINGS:
            rolled = np.mean((good[:, None] > good[None, :] * (1 + margin) + floor)[apart])
            caught = np.mean(bad[:, None] > good[None, :] * (1 + margin) + floor)
            log.info(f"    margin {margin:4.2f} floor {floor:.1e}: steady rolled back {rolled:.3f}, "
                     f"worse rolled back {caught:.3f}")
    log.info("steady EPs " + ", ".join(f"{v:.3e}" for v in block))
    log.info("worse EPs " + ", ".join(f"{v:.3e}" for v in worse_block))

    # CHECKS
    for number, r in enumerate(steady + worse_results):
        if abs(r["block"] - r["model"]) > EP_MODEL_TOLERANCE * r["model"]:
            errors.append(f"VERIFY {number}: EP {r['block']:.4e}, model {r['model']:.4e}")
        if r["lag"] != 0:
            errors.append(f"VERIFY {number}: lag {r['lag']} on a loop with exact LOOP_DELAY")
    added = (block - best) / best
    if added.max() > ALIGN_SHARE_MAX:
        errors.append(f"alignment adds up to {added.max():.3f} of the best EP, limit {ALIGN_SHARE_MAX}")
    if worse_long_run < WORSE_RATIO * long_run:
        errors.append(f"the worse PA has {worse_long_run / long_run:.2f} times the long-run EP, "
                      f"at least {WORSE_RATIO} needed")
    assert not errors, "; ".join(errors)
