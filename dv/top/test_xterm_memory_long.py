import cocotb
import numpy as np

from model import control, gmp, pa, signals
from model.control import ControlModel
from model.gmp import Structure
from tb_control import Bench
from tb_loop import AdaptingChannel, Loop, Source, configure_channels, wait_loop
from test_xterm_adapt import (ACLR_MODEL_TOLERANCE, CAPTURE_LEN, COEF_PAIRING_ACTIVE, LAMBDA_EXP, LINEARIZATION_TERMS,
                              SOURCE_LEN, Comparison, cross_terms, padded, write_pairing)

ROUNDS = 3
MODEL_GAIN_MIN = 5.0  # dB, below this the stimulus cannot tell a fitted cross term from an empty one


def supply_line_loop(bench, seed=3):
    source = Source(bench.channels, SOURCE_LEN)
    for c in range(bench.channels):
        source.set_channel(c, signals.qam16(SOURCE_LEN, 0.2, seed=seed + 101 * c, periodic=True))
    loop = Loop(bench, source, 1.0)
    for c, path in enumerate(loop.paths):
        path.pa = pa.SupplyLineAmplifier(pa.supply_line_drive(source.x[:, c], 2.0))

    # The float model fits against block(), so the stream must be the same PA one sample late
    check = pa.SupplyLineAmplifier(loop.paths[0].pa.drive)
    x = source.x[:2048, 0]
    streamed = np.concatenate([check.stream(x[k:k + 32]) for k in range(0, len(x), 32)])
    assert np.allclose(streamed[1:], check.block(x)[:-1], rtol=0, atol=1e-12), "stream and block of the PA differ"
    return loop


class StagedComparison(Comparison):
    """One channel adapted first with no cross term and then with the linearization pairing, each stage
    beside its own float model on the rows the block captured.

    The models align each capture by its fractional delay as ALIGN does, because this PA delays its output
    by about 0.2 of a sample, which the causal memory taps of a model fitted at zero delay follow only in
    part."""

    def __init__(self, bench, loop, count, channel):
        self.bench = bench
        self.loop = loop
        self.model = ControlModel(bench.channels, nodes=bench.nodes)
        self.terms = padded(LINEARIZATION_TERMS, count)
        chan = AdaptingChannel(bench, loop, self.model, channel)
        self.stages = {}
        for name, terms in (("plain", padded((), count)), ("cross", self.terms)):
            structure = Structure(bench.order, bench.depth, terms)
            reference = gmp.GmpLoop(loop.paths[channel].pa.block, structure, 2.0 ** -LAMBDA_EXP, CAPTURE_LEN,
                                    bench.nodes, fractional=True)
            self.stages[name] = (chan, reference, terms)
        self.lanes = {}
        self.aclr = {}

    async def enter(self, name):
        """Write the stage's pairing. The cross model starts from the memory coefficients that the plain
        stage left, as the block's active bank does."""
        chan, reference, terms = self.stages[name]
        if name == "cross":
            _, plain, _ = self.stages["plain"]
            reference.coefs = np.concatenate([plain.coefs, np.zeros(reference.structure.size - len(plain.coefs),
                                                                    dtype=complex)])
        await write_pairing(self.bench, self.model, chan.ch, terms)
        self.lanes = {name: self.stages[name]}

    async def check_pairing(self, name):
        chan, _, terms = self.stages[name]
        word = gmp.pairing_word(terms)
        active = await self.bench.read(control.WIN_COEF + control.WIN_COEF_STRIDE * chan.ch + COEF_PAIRING_ACTIVE)
        if active != word:
            chan.fail(f"{name} stage: active pairing {active:#010x}, expected {word:#010x}")

    def stage_errors(self):
        chan, _, _ = self.stages["cross"]
        errors = list(chan.errors)
        plain_seen, plain_expected = self.aclr["plain"]["plain"]
        seen, expected = self.aclr["cross"]["cross"]
        gain, model_gain = seen - plain_seen, expected - plain_expected
        self.bench.log.info(f"ACLR with no term {plain_seen:.1f} dB (model {plain_expected:.1f} dB), with two "
                            f"terms {seen:.1f} dB (model {expected:.1f} dB), gain {gain:+.1f} dB "
                            f"(model {model_gain:+.1f} dB)")
        if model_gain < MODEL_GAIN_MIN:
            errors.append(f"the float model gains {model_gain:+.1f} dB from the cross terms on these captures, "
                          f"below the {MODEL_GAIN_MIN} dB the stimulus must give")
        if abs(seen - expected) > ACLR_MODEL_TOLERANCE:
            errors.append(f"ACLR with cross terms {seen:.1f} dB, float model {expected:.1f} dB")
        if abs(gain - model_gain) > ACLR_MODEL_TOLERANCE:
            errors.append(f"cross terms gain {gain:+.1f} dB over the stage without them, "
                          f"float model {model_gain:+.1f} dB")
        return errors


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_xterm_memory_aclr(dut):
    """Three kept ILA rounds with no cross term, then three with the linearization pairing, on a PA whose supply
    line gives it envelope memory around each sample."""
    bench = Bench(dut)
    await bench.start()
    count = await cross_terms(bench)
    assert count >= 2, f"the linearization pairing needs two cross terms, the build has {count}"
    channel = 2 % bench.channels
    loop = supply_line_loop(bench)
    loop.start()
    await configure_channels(bench)
    comparison = StagedComparison(bench, loop, count, channel)

    # NO PREDISTORTION
    await comparison.enter("plain")
    await wait_loop(bench, loop, 9000)
    await comparison.measure("none")

    # MEMORY POLYNOMIAL ONLY
    await comparison.poly_rounds(ROUNDS, "no cross term")
    await comparison.measure("plain")
    await comparison.check_pairing("plain")

    # TWO CROSS TERMS
    await comparison.enter("cross")
    await comparison.poly_rounds(ROUNDS, f"pairing {gmp.pairing_word(comparison.terms):#010x}")
    await comparison.measure("cross")
    await comparison.check_pairing("cross")
    await comparison.check_banks("cross rounds")

    loop.stop()
    errors = comparison.stage_errors()
    assert not errors, "; ".join(errors)
