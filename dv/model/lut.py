import numpy as np

from .build import COEF_ONE, FRAC_ONE
from .fixed import round_shift, saturate
from .lms import table_nodes
from .mag import envelope


class BankedTable:
    """Two banks of complex gain nodes with identity flags and a bank select.

    A bank leaves identity only once every node of every tap has been written since the last reset or
    CLEAR, so a partly written bank still reads as identity."""

    def __init__(self, taps, nodes):
        self.taps = taps
        self.nodes = nodes
        self.banks = [np.zeros((taps, nodes, 2), dtype=np.int64) for _ in range(2)]
        self.written = [np.zeros((taps, nodes), dtype=bool) for _ in range(2)]
        self.identity = [True, True]
        self.select = 0

    def reset(self):
        self.clear()
        self.select = 0

    def clear(self):
        self.identity = [True, True]
        for written in self.written:
            written[:] = False

    def write_shadow(self, table):
        """Whole taps from tap 0 on. A write of fewer taps than the bank has (the memory taps of a stage
        with cross tables) leaves the other taps and the identity record as they were."""
        shadow = 1 - self.select
        taps = np.array(table, dtype=np.int64).reshape(-1, self.nodes, 2)
        self.banks[shadow][:len(taps)] = taps
        self.written[shadow][:len(taps)] = True
        self.identity[shadow] = self.identity[shadow] and not self.written[shadow].all()

    def write_nodes(self, words):
        """Some nodes of the shadow bank, as (tap, node, gain_i, gain_q)."""
        shadow = 1 - self.select
        for tap, node, gain_i, gain_q in words:
            self.banks[shadow][tap, node] = (gain_i, gain_q)
            self.written[shadow][tap, node] = True
        self.identity[shadow] = self.identity[shadow] and not self.written[shadow].all()

    def apply_op(self, kind, payload):
        if kind == "write":
            self.write_shadow(payload)
        elif kind == "nodes":
            self.write_nodes(payload)
        elif kind == "clear":
            self.clear()

    def selects(self, swap, ops):
        """Bank read by every sample, and a snapshot of (identity, table) per bank change."""
        m = len(swap)
        bank = np.zeros(m, dtype=np.int64)
        version = np.zeros(m, dtype=np.int64)
        snapshots = [self.snapshot()]
        ops = sorted(ops, key=lambda op: op[0])
        pending = 0
        for k in range(m):
            while pending < len(ops) and ops[pending][0] <= k:
                self.apply_op(ops[pending][1], ops[pending][2])
                snapshots.append(self.snapshot())
                pending += 1
            if swap[k]:
                self.select ^= 1
            bank[k] = self.select
            version[k] = len(snapshots) - 1
        while pending < len(ops):
            self.apply_op(ops[pending][1], ops[pending][2])
            pending += 1
        return bank, version, snapshots

    def snapshot(self):
        return (list(self.identity), [b.copy() for b in self.banks])


class GainTable:
    """Interpolated complex gain table ahead of the polynomial stage."""

    def __init__(self, nodes):
        self.table = BankedTable(1, nodes)
        self.nodes = nodes

    def reset(self):
        self.table.reset()

    def run(self, y_i, y_q, valid, swap, ops):
        bank, version, snapshots = self.table.selects(swap, ops)
        index, frac = envelope(y_i, y_q, self.nodes)
        self.last_node_hits = int(np.count_nonzero((frac == FRAC_ONE) & np.asarray(valid, dtype=bool)))
        v_i = np.array(y_i, dtype=np.int64)
        v_q = np.array(y_q, dtype=np.int64)
        clipped = np.zeros(len(v_i), dtype=bool)
        for ver, (identity, banks) in enumerate(snapshots):
            for b in range(2):
                use = (version == ver) & (bank == b)
                if not use.any() or identity[b]:
                    continue
                g_i, g_q = interpolate(banks[b][0], index[use], frac[use])
                p_i = y_i[use] * g_i - y_q[use] * g_q
                p_q = y_i[use] * g_q + y_q[use] * g_i
                v_i[use], v_q[use], clipped[use] = round_saturate(p_i, p_q)
        v_i = np.where(valid, v_i, 0)
        v_q = np.where(valid, v_q, 0)
        return v_i, v_q, bank, clipped & np.asarray(valid, dtype=bool)


def interpolate(nodes, index, frac):
    left = nodes[index]
    right = nodes[index + 1]
    g_i = left[:, 0] + round_shift((right[:, 0] - left[:, 0]) * frac, 12)
    g_q = left[:, 1] + round_shift((right[:, 1] - left[:, 1]) * frac, 12)
    return g_i, g_q


def round_saturate(p_i, p_q):
    """round_15 then sat16 of both parts, with the clip flag of the sample."""
    r_i = round_shift(p_i, 15)
    r_q = round_shift(p_q, 15)
    s_i = saturate(r_i, 16)
    s_q = saturate(r_q, 16)
    return s_i, s_q, (s_i != r_i) | (s_q != r_q)


def identity_table(taps, nodes, tap0_one=True):
    table = np.zeros((taps, nodes, 2), dtype=np.int64)
    if tap0_one:
        table[0, :, 0] = COEF_ONE
    return table


def bank_from_binary32(words):
    """Gain-table bank from the solver's binary32 node words (re, im), converted as the solver writes them."""
    return table_nodes(words)[np.newaxis]
