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
from obs_bench import rng_for  # noqa: E402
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
