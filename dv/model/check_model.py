import sys

import numpy as np

from . import control, pairing
from .build import COEF_ONE, POLY_NODES, XTERM_OFFSETS, Build, lat_total
from .control import ControlModel, Outcome, Status
from .mag import envelope
from .mpoly import PolyStage


# SCALAR REFERENCE OF THE POLYNOMIAL STAGE
def node_gain(nodes, index, frac):
    left, right = nodes[index], nodes[index + 1]
    return [int(left[p]) + ((int(right[p]) - int(left[p])) * frac + 2048 >> 12) for p in range(2)]


def reference_output(v, depth, cross_terms, banks, identity, words, bank_of):
    """u(n) sample by sample, from the interface formula; v is a list of (i, q), zero outside."""
    index, frac = envelope(np.array([s[0] for s in v]), np.array([s[1] for s in v]), POLY_NODES)

    def at(n):
        return v[n] if 0 <= n < len(v) else (0, 0)

    def position(n):
        return (int(index[n]), int(frac[n])) if 0 <= n < len(v) else (0, 0)

    out = []
    for n in range(len(v)):
        b = bank_of[n]
        acc = [0, 0]
        terms = [(m, m, m) for m in range(depth)]
        if not identity[b]:
            terms += [(depth + j, d, d + l) for j, d, l in pairing.enabled(words[b], cross_terms)]
        for tap, data, env in terms:
            s_i, s_q = at(n - data)
            if identity[b]:
                g = [COEF_ONE, 0] if tap == 0 else [0, 0]
            else:
                g = node_gain(banks[b][tap], *position(n - env))
            acc[0] += s_i * g[0] - s_q * g[1]
            acc[1] += s_i * g[1] + s_q * g[0]
        out.append(tuple(max(-32768, min(32767, a + (1 << 14) >> 15)) for a in acc))
    return out


def random_bank(rng, taps):
    bank = np.zeros((taps, POLY_NODES, 2), dtype=np.int64)
    bank[0, :, 0] = COEF_ONE
    bank += rng.integers(-9000, 9000, size=bank.shape)
    return bank


def random_samples(rng, count, gaps=True):
    v = rng.integers(-30000, 30000, size=(count, 2))
    valid = rng.random(count) > (0.2 if gaps else 0.0)
    v[~valid] = 0
    return v, valid


# CHECKS
def check_every_pairing(rng, failures):
    """Every (d, l) at M = 4 as one enabled term, and all four terms at once, bank by bank."""
    depth, cross_terms = 4, 4
    count = 400
    cases = [[(d, l)] for d, l in pairing.every_term(depth)]
    cases.append([(0, -1), (3, 3), (1, 1), (2, 2)])
    for case in cases:
        stage = PolyStage(depth, cross_terms)
        bank = random_bank(rng, depth + cross_terms)
        word = pairing.pack([pairing.Term(True, d, l) for d, l in case])
        stage.table.banks[1] = bank.copy()
        stage.table.identity = [True, False]
        stage.pairing = [0, word]
        v, valid = random_samples(rng, count)
        swap = np.zeros(count, dtype=bool)
        swap[count // 2] = True
        u_i, u_q, banks, _ = stage.run(v[:, 0], v[:, 1], valid, swap, [])
        want = reference_output([tuple(s) for s in v], depth, cross_terms, [None, bank], [True, False],
                                [0, word], banks)
        seen = list(zip(u_i.tolist(), u_q.tolist()))
        wrong = [n for n in range(count) if valid[n] and seen[n] != want[n]]
        if wrong:
            failures.append(f"pairing {case}: {len(wrong)} outputs differ, first at {wrong[0]}")
        if banks[count // 2 - 1] != 0 or banks[count // 2] != 1:
            failures.append(f"pairing {case}: the tagged sample is not the first of the new bank")


def check_disabled_and_release(rng, failures):
    """A build with cross tables and every term disabled, or with enabled terms in an identity bank,
    gives the release 1.0 output."""
    depth = 3
    v, valid = random_samples(rng, 500)
    bank = random_bank(rng, depth + 2)
    release = PolyStage(depth, 0)
    release.table.banks[0] = bank[:depth].copy()
    release.table.identity = [False, True]
    want = release.run(v[:, 0], v[:, 1], valid, np.zeros(500, dtype=bool), [])[:2]
    stage = PolyStage(depth, 2)
    stage.table.banks[0] = bank.copy()
    stage.table.identity = [False, True]
    disabled = pairing.pack([pairing.Term(False, 1, 2), pairing.Term(False, 0, -1)])
    stage.pairing = [disabled, pairing.pack([pairing.Term(True, 0, -1)])]
    seen = stage.run(v[:, 0], v[:, 1], valid, np.zeros(500, dtype=bool), [])[:2]
    if not all(np.array_equal(a, b) for a, b in zip(want, seen)):
        failures.append("disabled terms change the output")
    identity = PolyStage(depth, 2)
    identity.pairing = [pairing.pack([pairing.Term(True, 0, -1), pairing.Term(True, 2, 3)])] * 2
    out = identity.run(v[:, 0], v[:, 1], valid, np.zeros(500, dtype=bool), [])[:2]
    if not (np.array_equal(out[0], v[:, 0] * valid) and np.array_equal(out[1], v[:, 1] * valid)):
        failures.append("an identity bank with enabled terms is not pass-through")


def check_pairing_ops(rng, failures):
    """A pairing write lands in the shadow bank, a swap brings it in, clear disables both banks."""
    depth, cross_terms = 2, 1
    count = 300
    stage = PolyStage(depth, cross_terms)
    bank = random_bank(rng, depth + cross_terms)
    word = pairing.pack([pairing.Term(True, 1, -1)])
    v, valid = random_samples(rng, count, gaps=False)
    swap = np.zeros(count, dtype=bool)
    swap[100] = True
    ops = [(10, "write", bank), (20, "pairing", word), (200, "clear", None)]
    u_i, u_q, banks, _ = stage.run(v[:, 0], v[:, 1], valid, swap, ops)
    want = reference_output([tuple(s) for s in v], depth, cross_terms, [None, bank], [True, False],
                            [0, word], banks)
    seen = list(zip(u_i.tolist(), u_q.tolist()))
    for n in range(count):
        expected = tuple(v[n]) if n >= 200 else want[n]
        if seen[n] != expected:
            failures.append(f"pairing write, swap and clear: output {n} is {seen[n]}, expected {expected}")
            break
    if stage.pairing != [0, 0]:
        failures.append(f"clear leaves the pairing {stage.pairing}")


def check_fields(failures):
    word = pairing.pack([pairing.Term(True, 2, -1), pairing.Term(False, 7, 0), pairing.Term(True, 0, 3)])
    back = pairing.unpack(word, 3)
    if [(t.enable, t.delay, t.offset) for t in back] != [(True, 2, -1), (False, 7, 0), (True, 0, 3)]:
        failures.append(f"pack and unpack disagree: {back}")
    if word & 0xFF != 0b0111_0101:
        failures.append(f"term 0 byte {word & 0xFF:#x}, expected 0x75 (enable, d 2, l -1)")
    if pairing.register_value(0xFFFFFFFF, 2) != 0x7F7F:
        failures.append("the register keeps bytes or bits that do not exist")
    legal = [
        ([pairing.Term(True, 0, 1), pairing.Term(True, 0, 1)], 3, False),
        ([pairing.Term(True, 0, 1), pairing.Term(False, 0, 1)], 3, True),
        ([pairing.Term(True, 3, 1)], 3, False),
        ([pairing.Term(True, 2, 1)], 3, True),
        ([pairing.Term(False, 7, 0)], 3, True),
    ]
    legal += [([pairing.Term(True, 0, l)], 3, l in XTERM_OFFSETS) for l in range(-4, 4)]
    for terms, depth, want in legal:
        if pairing.legal(pairing.pack(terms), 4, depth) != want:
            failures.append(f"legal({terms}, M = {depth}) should be {want}")
    if pairing.legal(pairing.pack([pairing.Term(), pairing.Term(), pairing.Term(True, 0, 1),
                                   pairing.Term(True, 0, 1)]), 2, 3) is not True:
        failures.append("terms at or above CROSS_TERMS are checked")


def check_budgets(failures):
    if lat_total(0) != 126 or lat_total(2) != 127:
        failures.append(f"latency {lat_total(0)} and {lat_total(2)}, expected 126 and 127")
    if Build(1, 7, 4, 64, 4).latency > 128 or Build(1, 7, 4, 64, 4).coefficients_max != 52:
        failures.append("the largest build breaks 128 cycles or 52 coefficients")
    if (control.cap_margin(0), control.cap_margin(2)) != (136, 140):
        failures.append("capture margin is not 136 and 140")
    if (control.cap_len_max(0), control.cap_len_max(1)) != (3960, 3956):
        failures.append("longest capture is not 3960 and 3956")
    if control.build_word(4, 5, 3, 32, 2) >> 20 & 7 != 2:
        failures.append("BUILD[22:20] does not hold CROSS_TERMS")


def check_control(failures):
    """Pairing per bank through SOLVE, COMMIT, rollback and CLEAR, and the refusals."""
    model = ControlModel(2, depth=3, cross_terms=2)
    a = pairing.pack([pairing.Term(True, 0, -1), pairing.Term(True, 0, 1)])
    b = pairing.pack([pairing.Term(True, 2, 3)])
    ok = Outcome(ep=0.01)

    def run(cmd, outcome=ok):
        return model.execute(cmd, outcome)

    model.write_pairing(0, a)
    for cmd in (control.capture(0, 512), control.align(0, 8), control.solve(0)):
        run(cmd)
    if model.bank_pairing(0, active=False) != a or model.bank_pairing(0) != 0:
        failures.append("SOLVE does not stage its pairing in the shadow bank")
    if not model.write_pairing(0, b, solve_pending=True) or model.read_pairing(0) != a:
        failures.append("a PAIRING write with a SOLVE pending is not refused")
    if model.write_pairing(1, b, solve_pending=False) or model.read_pairing(1) != b:
        failures.append("a PAIRING write of another channel is refused")
    run(control.commit(0))
    if model.bank_pairing(0) != a or model.bank_pairing(0, active=False) != 0:
        failures.append("COMMIT does not swap the pairing with the tables")
    model.write_pairing(0, b)
    for cmd in (control.capture(0, 512), control.align(0, 8)):
        run(cmd)
    if run(control.solve(0), Outcome(ep=1.0)) != Status.ROLLED_BACK or model.bank_pairing(0) != 0:
        failures.append("a rollback does not restore the previous pairing")
    model.write_pairing(0, pairing.pack([pairing.Term(True, 1, 2), pairing.Term(True, 1, 2)]))
    if run(control.solve(0)) != Status.BAD_COMMAND:
        failures.append("SOLVE with two equal terms is not BAD_COMMAND")
    model.write_pairing(0, pairing.pack([pairing.Term(True, 3, 1)]))
    if run(control.solve(0)) != Status.BAD_COMMAND:
        failures.append("SOLVE with d = M is not BAD_COMMAND")
    model.write_pairing(0, pairing.pack([pairing.Term(True, 0, 0)]))
    if run(control.solve(0)) != Status.BAD_COMMAND:
        failures.append("SOLVE with l = 0 is not BAD_COMMAND")
    model.write_pairing(0, a)
    for cmd in (control.capture(0, 512), control.align(0, 8), control.solve(0), control.commit(0)):
        run(cmd)
    run(control.clear(0))
    if model.bank_pairing(0) != 0 or model.bank_pairing(0, active=False) != 0 or model.read_pairing(0) != a:
        failures.append("CLEAR does not disable both banks, or changes the PAIRING register")


def main():
    rng = np.random.default_rng(11)
    failures = []
    check_every_pairing(rng, failures)
    check_disabled_and_release(rng, failures)
    check_pairing_ops(rng, failures)
    check_fields(failures)
    check_budgets(failures)
    check_control(failures)
    for failure in failures:
        print("FAIL", failure)
    print(f"model checks: {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
