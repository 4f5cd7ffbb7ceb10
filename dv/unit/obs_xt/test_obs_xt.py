"""The observation bench of dv/unit/obs at a build with two cross terms: capture layout, stream and
the cross columns of the basis."""

import cmath
import os
import sys

os.environ["OBS_CROSS_TERMS"] = "2"
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "obs"))

import numpy as np  # noqa: E402

import cocotb  # noqa: E402

import obs_model as model  # noqa: E402
from model import lsq, pa, signals  # noqa: E402
from model.mag import envelope  # noqa: E402
from obs_bench import float_bits, rng_for  # noqa: E402
from test_obs import (  # noqa: E402,F401
    ST_OK,
    Scenario,
    align_case,
    attach,
    capture_and_read,
    new_bench,
    replica_tables,
    run_pass,
    test_align_fraction_and_gain,
    test_capture_tdd_trigger,
)
from test_obs_gain import test_gain_window_edges  # noqa: E402,F401

COUNT = 400
MEMORY_COLUMNS = 15  # K M of the default build


def pairing_word(*terms):
    """PAIRING word from (j, d, l) of the enabled terms."""
    return sum((1 | (d << 1) | ((l & 7) << 4)) << (8 * j) for j, d, l in terms)


# Pairings of the default build (d up to 2), with term 0 disabled in the last so that packing shows
PAIRINGS = [
    pairing_word((0, 0, 1), (1, 0, -1)),
    pairing_word((0, 2, 3), (1, 1, 2)),
    pairing_word((1, 1, -1)),
]


def float_cross(samples, order, d, l, k, basis_on_x):
    """s(n - d) q_k(|s(n - d - l)|) over n = 0 .. COUNT-1 in double precision."""
    s = np.array([complex(*(smp[0] if basis_on_x else smp[2])) for smp in samples]) / 32768
    r = np.minimum(np.abs(s), 1.0)
    q = np.polyval([model.coefficient(k, power) for power in range(k, 0, -1)], r)
    first = 2 + model.BACK
    n = np.arange(COUNT) + first
    return s[n - d] * q[n - d - l]


async def prepare(dut, name):
    bench = await new_bench(dut)
    scenario = Scenario(name, delay=1.6, gain=0.8 * cmath.exp(-0.3j), rms=0.35, noise=0.001)
    attach(bench, 1, scenario)
    tables = replica_tables(rng_for("tables"), bench.depth)
    await bench.write_replica(tables, model.CROSS_TERMS)
    ref, obs, _, _ = await capture_and_read(bench, 1, 512)
    expected, _ = await align_case(bench, ref, obs, 512, 8)
    assert expected.status == ST_OK
    return bench, ref, obs, model.replica_output(ref, tables, bench.depth), expected


@cocotb.test()
async def test_cross_columns(dut):
    """R and EP lanes over cross and memory columns of three pairings, on both basis signals,
    bit-exact with the model and near the double-precision basis."""
    bench, ref, obs, replica, expected = await prepare(dut, "cross")
    last = MEMORY_COLUMNS + 2 * (bench.order - 1) - 1
    for pairing in PAIRINGS:
        terms = model.enabled_terms(pairing)
        top = MEMORY_COLUMNS + len(terms) * (bench.order - 1) - 1
        passes = [
            [(model.LANE_R, MEMORY_COLUMNS, MEMORY_COLUMNS), (model.LANE_R, MEMORY_COLUMNS + 1, top),
             (model.LANE_R, 0, MEMORY_COLUMNS + 3), (model.LANE_R, 14, top)],
            [(model.LANE_R, 3, 7), (model.LANE_EP, 0, 0), (model.LANE_R, top - 4, top - 2),
             (model.LANE_R, top, top)],
        ]
        assert top <= last
        for basis_on_x in (False, True):
            for lanes in passes:
                results, samples, _ = await run_pass(bench, ref, obs, replica, expected, COUNT, lanes,
                                                     basis_on_x, pairing, check_replica=False)
                for lane, (op, a, b) in enumerate(lanes):
                    if op != model.LANE_R or a < MEMORY_COLUMNS or b != a:
                        continue
                    e, k = model.cross_column(bench.order, a, MEMORY_COLUMNS)
                    d, l = terms[e]
                    column = float_cross(samples, bench.order, d, l, k, basis_on_x)
                    want = float(np.sum(np.abs(column) ** 2))
                    got = model.binary32_value(results[lane][0])
                    assert abs(got - want) <= 2e-3 * want, \
                        f"pairing {pairing:08x} column {a}: {got} against {want} in double precision"


@cocotb.test()
async def test_cross_target(dut):
    """P lanes of the cross columns against the loaded replica, bit-exact with the model."""
    bench, ref, obs, replica, expected = await prepare(dut, "target")
    for pairing in PAIRINGS:
        top = MEMORY_COLUMNS + len(model.enabled_terms(pairing)) * (bench.order - 1) - 1
        lanes = [(model.LANE_P, MEMORY_COLUMNS, 0), (model.LANE_P, top, 0), (model.LANE_P, 2, 0),
                 (model.LANE_R, MEMORY_COLUMNS + 1, 1)]
        for basis_on_x in (False, True):
            await run_pass(bench, ref, obs, replica, expected, COUNT, lanes, basis_on_x, pairing)


@cocotb.test()
async def test_cross_pass_cycles(dut):
    """75 back-to-back passes of 1024 samples with two terms enabled, the passes of one ILA round
    at n = 23, timed from the first acceptance to the last done."""
    bench = await new_bench(dut)
    scenario = Scenario("cycles", delay=-30.4, gain=0.7, noise=0.0005)
    attach(bench, 1, scenario)
    ref, obs, _, _ = await capture_and_read(bench, 1, 1024)
    expected, _ = await align_case(bench, ref, obs, 1024, 64)
    assert expected.status == ST_OK
    pairing = PAIRINGS[0]
    lanes = [(model.LANE_R, 15, 22), (model.LANE_R, 2, 18), (model.LANE_P, 20, 0), (model.LANE_EP, 0, 0)]
    requests = [bench.correlate(1024, lanes, False, pairing) for _ in range(75)]
    for request in requests:
        await bench.wait(request)
    total = requests[-1].done - requests[0].accepted
    dut._log.info(f"75 passes of 1024 samples with two cross terms: {total} cycles, "
                  f"{total / 75:.1f} per pass")
    samples = model.stream(ref, obs, ref, expected, 4 - bench.depth, 1024 + bench.depth + 3)
    want = model.pass_results(samples, 1024, bench.depth, bench.order, lanes, False, bench.ep_peak,
                              model.enabled_terms(pairing))
    # the replica of this bench is identity, so r_al equals x_al only once its latency matches
    for request in requests:
        assert [request.result[lane] for lane in (0, 1, 3)] == [want[lane] for lane in (0, 1, 3)]
    assert total <= 75 * (1024 + bench.depth + 37) + 100, f"passes took {total} cycles"


# PRECISION OF THE CROSS COLUMNS
FIT_COUNT = 512
FIT_LAMBDA = 2.0 ** -20
FIT_TOLERANCE = 1e-3
DR11_TAPS = (1.0, 0.3 - 0.15j, 0.12 + 0.08j)
DR11_PAIRING = pairing_word((0, 0, 1), (1, 0, -1))
SOURCE_LEN = 8192
VALUE_TOP = (1 << 17) - 1


def white_source(top, seed=534):
    """Independent samples with an envelope uniform on [0, top], as the top-level pairing test drives
    its channel. Neighbouring envelopes are unrelated, so q_k of a neighbour often sits near |q_k(0)|
    while the multiplied sample is large."""
    rng = np.random.default_rng(seed)
    return rng.uniform(0.0, top, SOURCE_LEN) * np.exp(2j * np.pi * rng.uniform(0.0, 1.0, SOURCE_LEN))


class PaLoop:
    """A periodic source through the PA model with memory and the observation ADC."""

    def __init__(self, x, loop_delay=40):
        i, q = signals.to_fixed(x)
        path = pa.ObservationPath(0.285, taps=DR11_TAPS)
        words, _ = path.stream(np.tile(signals.from_fixed(i, q), 3))
        words = words[SOURCE_LEN + pa.FractionalDelay.CENTRE:][:SOURCE_LEN].astype(np.int64)
        obs_i = (words & 0x3FFF) - ((words >> 13 & 1) << 14)
        obs_q = (words >> 14 & 0x3FFF) - ((words >> 27 & 1) << 14)
        self.ref_list = list(zip(i.tolist(), q.tolist()))
        self.obs_list = list(zip(obs_i.tolist(), obs_q.tolist()))
        self.loop_delay = loop_delay

    def tap(self, c):
        return self.ref_list[c % SOURCE_LEN]

    def observation(self, c):
        return self.obs_list[(c - self.loop_delay) % SOURCE_LEN]

    def memories(self, start, length=FIT_COUNT):
        """The capture memories of a window that starts at source row start, as hdp_cap writes them."""
        rows = [(start + a) % SOURCE_LEN for a in range(length + model.CAP_MARGIN)]
        return [self.ref_list[row] for row in rows], [self.obs_list[row] for row in rows]


def fit_stream(ref, obs, alignment, depth):
    """(x_al, r_al, y~) of n = 1 - depth - 3 .. FIT_COUNT with an identity replica."""
    return model.stream(ref, obs, ref, alignment, 4 - depth, FIT_COUNT + depth + 3)


def fit_bases(samples, order, depth, terms):
    """Basis columns of y~ over n = 0 .. FIT_COUNT-1 in full-scale units, in four forms: double precision,
    the correlator's (cross columns of order k shifted by t_k), unshifted and unsaturated, and unshifted in
    18 bits. Also the share of unshifted cross values that 18 bits cannot hold."""
    y = np.array([sample[2] for sample in samples], dtype=np.int64)
    index, frac = envelope(np.clip(y[:, 0], -32768, 32767), np.clip(y[:, 1], -32768, 32767), model.POLY_NODES)
    r15 = ((4096 * index + frac) * model.RECIP_63 + (1 << 20)) >> 21
    q16 = []
    for k in range(1, order + 1):
        h = np.full(len(y), model.coefficient(k, k) << 16, dtype=np.int64)
        for power in range(k - 1, 0, -1):
            h = ((h * r15) >> 15) + (model.coefficient(k, power) << 16)
        q16.append(h)
    s = (y[:, 0] + 1j * y[:, 1]) / 32768
    r = np.minimum(np.abs(s), 1.0)
    q = [np.polyval([model.coefficient(k, power) for power in range(k, 0, -1)], r) for k in range(1, order + 1)]
    n = np.arange(FIT_COUNT) + depth - 1 + model.BACK

    def product(data, env, k, shift, width):
        parts = (y[data] * q16[k - 1][env][:, None] + (1 << (15 + shift))) >> (16 + shift)
        if width:
            parts = np.clip(parts, -VALUE_TOP - 1, VALUE_TOP)
        return (parts[:, 0] + 1j * parts[:, 1]) * 2.0 ** shift / 32768

    exact = [s[n - m] * q[k][n - m] for k in range(order) for m in range(depth)]
    memory = [product(n - m, n - m, k, 0, 18) for k in range(1, order + 1) for m in range(depth)]
    forms = {"double": list(exact), "shifted": list(memory), "wide": list(memory), "clamped": list(memory)}
    clamped = 0
    for d, l in terms:
        for k in range(2, order + 1):
            forms["double"].append(s[n - d] * q[k - 1][n - d - l])
            forms["shifted"].append(product(n - d, n - d - l, k, model.order_shift(k), 18))
            forms["wide"].append(product(n - d, n - d - l, k, 0, None))
            forms["clamped"].append(product(n - d, n - d - l, k, 0, 18))
            clamped += int(np.sum(np.abs(forms["wide"][-1] - forms["clamped"][-1]) > 0))
    share = clamped / max(1, FIT_COUNT * len(terms) * (order - 1))
    return {name: np.array(columns).T for name, columns in forms.items()}, share


def equilibrated_lstsq(columns, target):
    scale = 1.0 / np.sqrt(np.sum(np.abs(columns) ** 2, axis=0))
    count = columns.shape[1]
    stacked = np.vstack([columns * scale, np.sqrt(FIT_LAMBDA) * np.eye(count)])
    z = np.linalg.lstsq(stacked, np.concatenate([target, np.zeros(count)]), rcond=None)[0]
    scaled = columns * scale
    return z * scale, float(np.linalg.cond(scaled.conj().T @ scaled))


def relative_error(got, want):
    return float(np.linalg.norm(got - want) / np.linalg.norm(want))


def fit_target(samples, depth):
    return np.array([complex(*sample[1]) for sample in samples[depth - 1 + model.BACK:]][:FIT_COUNT]) / 32768


def fit_errors(samples, order, depth, terms):
    """Condition and distance from lstsq on the double-precision basis of each integer form."""
    forms, share = fit_bases(samples, order, depth, terms)
    target = fit_target(samples, depth)
    best, condition = equilibrated_lstsq(forms["double"], target)
    errors, outputs = {}, {}
    for name in ("shifted", "wide", "clamped"):
        fit = equilibrated_lstsq(forms[name], target)[0]
        errors[name] = relative_error(fit, best)
        outputs[name] = relative_error(forms["double"] @ fit, forms["double"] @ best)
    return condition, errors, outputs, share


@cocotb.test()
async def test_cross_fit_precision(dut):
    """Every R and P sum of one ILA problem with two cross terms, on the stimulus of the top-level
    pairing test. The fit from the correlator's binary32 sums must lie within 1e-3 of lstsq on the
    double-precision basis, with and without the cross columns. Model fits of more captures, of the
    memory columns at the same conditioning and of band-limited 16-QAM show what the order shifts cost."""
    bench = await new_bench(dut)
    order, depth = bench.order, bench.depth
    loop = PaLoop(white_source(0.97))
    attach(bench, 1, loop)
    ref, obs, _, _ = await capture_and_read(bench, 1, FIT_COUNT)
    alignment, _ = await align_case(bench, ref, obs, FIT_COUNT, 8)
    assert alignment.status == ST_OK
    terms = model.enabled_terms(DR11_PAIRING)
    size = MEMORY_COLUMNS + len(terms) * (order - 1)

    operations = [(model.LANE_R, a, b) for a in range(size) for b in range(a, size)]
    operations += [(model.LANE_P, a, 0) for a in range(size)]
    operations += [(model.LANE_OFF, 0, 0)] * (-len(operations) % 4)
    groups = [operations[first:first + 4] for first in range(0, len(operations), 4)]
    requests = [bench.correlate(FIT_COUNT, lanes, False, DR11_PAIRING) for lanes in groups]
    for request in requests:
        await bench.wait(request)

    samples = fit_stream(ref, obs, alignment, depth)
    want = model.pass_results(samples, FIT_COUNT, depth, order, operations, False, bench.ep_peak, terms)
    got = [result for request in requests for result in request.result]
    assert got == want, "pass results differ from the model"

    gram = np.zeros((size, size), dtype=complex)
    moment = np.zeros(size, dtype=complex)
    for (op, a, b), (re, im) in zip(operations, got):
        value = model.binary32_value(re) + 1j * model.binary32_value(im)
        if op == model.LANE_R:
            gram[a, b] = value
            gram[b, a] = np.conj(value)
        elif op == model.LANE_P:
            moment[a] = value

    errors = []
    forms, _ = fit_bases(samples, order, depth, terms)
    target = fit_target(samples, depth)
    for label, count in (("memory columns", MEMORY_COLUMNS), ("with the cross columns", size)):
        fit, _ = lsq.solve_equilibrated(gram[:count, :count], moment[:count], FIT_LAMBDA)
        best, condition = equilibrated_lstsq(forms["double"][:, :count], target)
        error = relative_error(fit, best)
        dut._log.info(f"{label}, n = {count}: condition {condition:.0f}, the fit from the correlator's sums "
                      f"lies {error:.2e} from lstsq on the double-precision basis")
        if error > FIT_TOLERANCE:
            errors.append(f"{label}: {error:.2e} from lstsq on the double-precision basis")

    # significant bits of the stored words, memory columns of tap 0 and the cross columns of term 0
    for column in list(range(0, MEMORY_COLUMNS, depth)) + list(range(MEMORY_COLUMNS, MEMORY_COLUMNS + order - 1)):
        shift = model.column_shift(order, depth, column)
        words = forms["shifted"][:, column] * 32768 / 2 ** shift
        rms = float(np.sqrt(np.mean(np.abs(words) ** 2)))
        peak = float(np.max(np.abs(np.r_[words.real, words.imag])))
        dut._log.info(f"column {column}, shift {shift}: rms {rms:.0f} LSB ({np.log2(rms):.1f} bits), "
                      f"peak {peak:.0f} of {VALUE_TOP}")

    # model fits of other captures
    cases = [("white 0.97", white_source(0.97), terms, start) for start in (1000, 3000, 5000, 7000)]
    cases += [("white 0.97", white_source(0.97), [], start) for start in (3000, 5000)]
    cases += [("white 0.8", white_source(0.8), [], start) for start in (3000, 6000)]
    qam = signals.qam16(SOURCE_LEN, 0.25, seed=3, periodic=True)
    cases += [("16-QAM", qam, case_terms, start) for case_terms in (terms, []) for start in (3000, 6000)]
    for label, source, case_terms, start in cases:
        case_ref, case_obs = PaLoop(source).memories(start)
        case_alignment = model.align(case_ref, case_obs, FIT_COUNT, 256, 8, float_bits(0.5))
        if case_alignment.status != ST_OK:
            errors.append(f"{label} at row {start} does not align in the model")
            continue
        condition, fits, outputs, share = fit_errors(fit_stream(case_ref, case_obs, case_alignment, depth),
                                                     order, depth, case_terms)
        dut._log.info(f"{label} at row {start}, n = {MEMORY_COLUMNS + len(case_terms) * (order - 1)}: "
                      f"condition {condition:.0f}, from lstsq on the double-precision basis "
                      f"{fits['shifted']:.2e} with the order shifts, {fits['wide']:.2e} unshifted and "
                      f"{fits['clamped']:.2e} unshifted in 18 bits ({100 * share:.2f}% of cross values clamped); "
                      f"fitted output {outputs['shifted']:.2e}, {outputs['wide']:.2e} and {outputs['clamped']:.2e} "
                      f"from that of lstsq")
    assert not errors, "; ".join(errors)
