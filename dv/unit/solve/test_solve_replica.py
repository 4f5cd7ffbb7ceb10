import numpy as np

import cocotb
from cocotb.triggers import FallingEdge

from model import gmp, lsq
from model import pairing as pairing_model
from model.fixed import binary32_to_coef
from test_solve import (
    CROSS_PAIRINGS,
    CROSS_TERMS,
    JOB_SOLVE,
    LAMBDA_EXP,
    MEMORY_DEPTH,
    MODE_TWO_PASS,
    NODES,
    NUM_COEFS,
    POLY_ORDER,
    ST_OK,
    Bench,
    Correlator,
    capture,
    check_cross_writes,
    equilibrated_lstsq,
    f32_bits,
    pairing_word,
    relative_error,
    replica,
)

TABLE_TOLERANCE = 2  # LSB between the binary32 conversion and the float64 model


# MODEL OF THE CONVERSION
def model_pairing(terms):
    """PAIRING word of (j, d, l) terms as the replica keeps it, terms at or above the build cleared."""
    slots = [pairing_model.Term()] * CROSS_TERMS
    for j, d, l in terms:
        slots[j] = pairing_model.Term(True, d, l)
    return pairing_model.register_value(pairing_model.pack(slots), CROSS_TERMS)


def table_words(values):
    """Node values in binary32, times 2^15, nearest even and saturated to 18 bits."""
    def part(array):
        return np.array([binary32_to_coef(f32_bits(value)) for value in array.ravel()],
                        dtype=float).reshape(array.shape)
    return part(values.real) + 1j * part(values.imag)


def conversion_model(memory, cross):
    """Memory taps and every cross table of the build from the memory coefficients and the cross
    array c[j, k - 2]."""
    nodes = np.arange(NODES) / (NODES - 1)
    memory_tables = lsq.tap_gains(memory, nodes, POLY_ORDER, MEMORY_DEPTH).T
    cross_tables = gmp.cross_tables(cross, POLY_ORDER, NODES)
    return table_words(memory_tables), table_words(cross_tables)


# TABLE WRITES
def conversions(bench, replica_write, since):
    """Table writes of one destination after since, one group per pairing write."""
    pairings = sorted((p for p in bench.pairing_writes if p[0] == replica_write and p[2] >= since),
                      key=lambda p: p[2])
    groups = []
    start = since
    for pairing in pairings:
        memory = [w for w in bench.table_writes
                  if w[0] == replica_write and start <= w[4] < pairing[2]]
        cross = [w for w in bench.cross_writes
                 if w[0] == replica_write and start <= w[4] < pairing[2]]
        groups.append((memory, cross, pairing))
        start = pairing[2] + 1
    late = [w for w in bench.table_writes + bench.cross_writes
            if w[0] == replica_write and w[4] >= start]
    assert not late, f"{len(late)} table writes after the last pairing write"
    return groups


def written(writes, taps, channel, what):
    """The tables of a group of writes, every node of every tap written exactly once."""
    tables = np.full((taps, NODES), np.nan, dtype=complex)
    for _, tap, node, value, _, write_channel in writes:
        assert write_channel == channel, f"{what} write to channel {write_channel}"
        assert tap < taps and node < NODES, f"{what} write to tap {tap}, node {node}"
        assert np.isnan(tables[tap, node]), f"{what} tap {tap}, node {node} written twice"
        tables[tap, node] = value
    assert len(writes) == taps * NODES, f"{len(writes)} {what} writes"
    return tables


def check_conversion(group, memory, cross, pairing, channel, what):
    """One conversion against the model: the memory taps, then the cross tables, then the pairing."""
    memory_writes, cross_writes, pairing_write = group
    want_memory, want_cross = conversion_model(memory, cross)
    got_memory = written(memory_writes, MEMORY_DEPTH, channel, f"{what} memory-tap")
    got_cross = written(cross_writes, CROSS_TERMS, channel, f"{what} cross-table")
    assert max(w[4] for w in memory_writes) < min(w[4] for w in cross_writes), \
        f"{what}: a cross table is written before the memory taps"
    assert pairing_write[2] > max(w[4] for w in cross_writes), \
        f"{what}: the pairing is written before its tables"
    assert pairing_write[3] == channel, f"{what}: pairing written to channel {pairing_write[3]}"
    assert pairing_write[1] == pairing, \
        f"{what}: pairing {pairing_write[1]:08x}, expected {pairing:08x}"

    worst_memory = float(np.max(np.abs(got_memory - want_memory)))
    worst_cross = np.max(np.abs(got_cross - want_cross), axis=1)
    for j in range(CROSS_TERMS):
        assert worst_cross[j] <= TABLE_TOLERANCE, \
            f"{what}: cross table {j} differs from the model by {worst_cross[j]:.0f} LSB"
    assert worst_memory <= TABLE_TOLERANCE, \
        f"{what}: memory taps differ from the model by {worst_memory:.0f} LSB"
    return max(worst_memory, float(np.max(worst_cross)))


# ACTIVE COPY
async def stage_active(bench, channel, terms, seed):
    """SOLVE with the given terms, its staged copy checked against lstsq, then made the active one.
    Returns the memory coefficients and the cross array of that copy."""
    dut = bench.dut
    x, y = capture("pa_cross" if terms else "pa", seed=seed)
    bench.correlator = Correlator(x, y, terms)
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=channel, pairing=pairing_word(terms))
    assert status == ST_OK, f"status {status} of the SOLVE that stages the bank"

    memory = await bench.read_coefficients(channel=channel, shadow=True)
    stored, staged_pairing = await bench.read_cross(channel=channel, shadow=True)
    stored = stored.reshape(CROSS_TERMS, POLY_ORDER - 1)
    enabled = {j for j, _, _ in terms}
    packed = np.concatenate([memory] + [stored[j] for j in sorted(enabled)])
    target = x[bench.correlator.rows][:bench.correlator.psi[0].shape[0]]
    expected, condition = equilibrated_lstsq(bench.correlator.psi[0], target, 2.0**-LAMBDA_EXP)
    error = relative_error(packed, expected)
    dut._log.info(f"staged bank, {len(terms)} cross terms enabled: condition {condition:.1f}, "
                  f"relative error {error:.2e}")
    assert condition <= 1e3, f"staging capture not well conditioned ({condition:.1f})"
    assert error <= 1e-3, f"staged coefficients {error:.2e} from lstsq"
    assert staged_pairing == pairing_word(terms), f"staged pairing {staged_pairing:08x}"
    for j in range(CROSS_TERMS):
        if j not in enabled:
            assert not np.any(stored[j]), f"term {j} is disabled but has cross coefficients"

    await FallingEdge(dut.clk)
    dut.bank_poly_active.value = 1 << channel
    _, active_pairing = await bench.read_cross(channel=channel, shadow=False)
    assert active_pairing == pairing_word(terms), f"active pairing {active_pairing:08x}"
    return memory, stored


def replica_target(x, tables, correlator):
    return replica(x, tables)[correlator.rows.start - (MEMORY_DEPTH - 1):][:correlator.psi[0].shape[0]]


# TESTS
@cocotb.test(skip=CROSS_TERMS == 0)
async def replica_load_cross_bank_for_solve_without_terms(dut):
    """The active copy enables every term of the build and the SOLVE none. The replica load converts
    the active copy with its own pairing, so its cross tables hold the active cross terms."""
    bench = Bench(dut)
    await bench.start()
    channel = 3
    active_terms = CROSS_PAIRINGS[CROSS_TERMS]
    memory, cross = await stage_active(bench, channel, active_terms, seed=5)

    x, y = capture("pa", seed=1)
    bench.correlator = Correlator(x, y)
    since = bench.cycle
    status, _, _, _, cycles = await bench.run_job(JOB_SOLVE, channel=channel, pairing=0)
    assert status == ST_OK, f"status {status}"

    groups = conversions(bench, 1, since)
    assert len(groups) == 1, f"{len(groups)} replica conversions"
    worst = check_conversion(groups[0], memory, cross, model_pairing(active_terms), channel,
                             "replica load")
    dut._log.info(f"replica load within {worst:.0f} LSB of the model, job {cycles} cycles")

    staged = await bench.read_coefficients(channel=channel, shadow=True)
    want_memory, _ = conversion_model(memory, cross)
    target = replica_target(x, want_memory, bench.correlator)
    expected, _ = equilibrated_lstsq(bench.correlator.psi[0], target, 2.0**-LAMBDA_EXP)
    error = relative_error(staged, expected)
    dut._log.info(f"fit on the regenerated target {error:.2e} from lstsq")
    assert error <= 1e-3, f"fit {error:.2e} from lstsq of the regenerated target"
    check_cross_writes(bench, 0, since, staged, [])


@cocotb.test(skip=CROSS_TERMS == 0)
async def replica_load_plain_bank_for_solve_with_terms(dut):
    """The reverse: the active copy is a fit without cross terms and the SOLVE enables every term.
    The replica's cross tables are zero and its pairing is zero."""
    bench = Bench(dut)
    await bench.start()
    channel = 1
    memory, cross = await stage_active(bench, channel, [], seed=4)

    terms = CROSS_PAIRINGS[CROSS_TERMS]
    x, y = capture("pa_cross", seed=7)
    bench.correlator = Correlator(x, y, terms)
    since = bench.cycle
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=channel, pairing=pairing_word(terms))
    assert status == ST_OK, f"status {status}"

    groups = conversions(bench, 1, since)
    assert len(groups) == 1, f"{len(groups)} replica conversions"
    worst = check_conversion(groups[0], memory, cross, model_pairing([]), channel, "replica load")
    dut._log.info(f"replica load within {worst:.0f} LSB of the model")

    staged = await bench.read_coefficients(channel=channel, shadow=True)
    stored, _ = await bench.read_cross(channel=channel, shadow=True)
    stored = stored.reshape(CROSS_TERMS, POLY_ORDER - 1)
    packed = np.concatenate([staged] + [stored[j] for j, _, _ in sorted(terms)])
    check_cross_writes(bench, 0, since, packed, terms)


@cocotb.test(skip=CROSS_TERMS == 0)
async def two_pass_replica_loads_without_terms(dut):
    """two_pass after an active copy that enables only the last term of the build, with a SOLVE that
    enables none and an EP pass ahead of the load. The replica load takes the active copy with its
    pairing and its unpacked columns, then the first fit is converted with the job's pairing."""
    bench = Bench(dut)
    await bench.start()
    channel = 2
    active_terms = CROSS_PAIRINGS[CROSS_TERMS][-1:]
    memory, cross = await stage_active(bench, channel, active_terms, seed=7)

    x, y = capture("pa", seed=6)
    bench.correlator = Correlator(x, y)
    since = bench.cycle
    status, _, _, _, _ = await bench.run_job(JOB_SOLVE, channel=channel, mode=MODE_TWO_PASS,
                                             verify=1, ep_base=1.0e6, pairing=0)
    assert status == ST_OK, f"status {status}"

    groups = conversions(bench, 1, since)
    assert len(groups) == 2, f"{len(groups)} replica conversions"
    worst = check_conversion(groups[0], memory, cross, model_pairing(active_terms), channel,
                             "replica load")
    dut._log.info(f"replica load within {worst:.0f} LSB of the model")

    want_memory, _ = conversion_model(memory, cross)
    target = replica_target(x, want_memory, bench.correlator)
    first, condition = equilibrated_lstsq(bench.correlator.psi[0], target, 2.0**-LAMBDA_EXP)
    assert condition <= 1e3, f"capture not well conditioned ({condition:.1f})"
    no_cross = np.zeros((CROSS_TERMS, POLY_ORDER - 1), dtype=complex)
    worst = check_conversion(groups[1], first, no_cross, model_pairing([]), channel, "first fit")
    dut._log.info(f"first fit within {worst:.0f} LSB of the model")
