import numpy as np

from .build import FRAC_ONE, POLY_NODES
from .lut import BankedTable, interpolate, round_saturate
from .mag import envelope
from .pairing import enabled


def shifted(values, delay):
    """values(n - delay) at every n, zero outside the segment; a negative delay looks ahead."""
    m = len(values)
    out = np.zeros(m, dtype=np.int64)
    if delay >= 0:
        if delay < m:
            out[delay:] = values[:m - delay]
    elif -delay < m:
        out[:m + delay] = values[-delay:]
    return out


class PolyStage:
    """Memory polynomial as one interpolated 64-node table per delay tap, then the cross terms.

    Taps 0 .. M-1 of the banked table are the memory taps and taps M .. M+C-1 the cross tables.
    Each bank carries its own pairing word, which reset and clear set to zero (every term disabled).
    """

    def __init__(self, depth, cross_terms=0):
        self.depth = depth
        self.cross_terms = cross_terms
        self.table = BankedTable(depth + cross_terms, POLY_NODES)
        self.pairing = [0, 0]

    def reset(self):
        self.table.reset()
        self.pairing = [0, 0]

    def run(self, v_i, v_q, valid, swap, ops):
        m = len(v_i)
        table_ops = [op for op in ops if op[1] != "pairing"]
        pairing_ops = sorted((op for op in ops if op[1] in ("pairing", "clear")), key=lambda op: op[0])

        # Pairing of each bank as every sample sees it, replayed over the same selects as the tables
        select = self.table.select
        pairings = np.zeros((m, 2), dtype=np.int64)
        pending = 0
        for k in range(m + 1):
            while pending < len(pairing_ops) and (k == m or pairing_ops[pending][0] <= k):
                kind, payload = pairing_ops[pending][1:]
                if kind == "pairing":
                    self.pairing[1 - select] = payload
                else:
                    self.pairing = [0, 0]
                pending += 1
            if k == m:
                break
            if swap[k]:
                select ^= 1
            pairings[k] = self.pairing

        bank, version, snapshots = self.table.selects(swap, table_ops)
        index, frac = envelope(v_i, v_q, POLY_NODES)
        self.last_node_hits = int(np.count_nonzero((frac == FRAC_ONE) & np.asarray(valid, dtype=bool)))
        acc_i = np.zeros(m, dtype=np.int64)
        acc_q = np.zeros(m, dtype=np.int64)
        word = pairings[np.arange(m), bank]

        # MEMORY TAPS
        for tap in range(self.depth):
            d_i, d_q = shifted(v_i, tap), shifted(v_q, tap)
            d_index, d_frac = shifted(index, tap), shifted(frac, tap)
            for ver, (identity, banks) in enumerate(snapshots):
                for b in range(2):
                    use = (version == ver) & (bank == b)
                    if not use.any():
                        continue
                    if identity[b]:
                        if tap == 0:
                            acc_i[use] += d_i[use] << 15
                            acc_q[use] += d_q[use] << 15
                        continue
                    g_i, g_q = interpolate(banks[b][tap], d_index[use], d_frac[use])
                    acc_i[use] += d_i[use] * g_i - d_q[use] * g_q
                    acc_q[use] += d_i[use] * g_q + d_q[use] * g_i

        # CROSS TERMS
        for pairing_word in np.unique(word) if self.cross_terms else ():
            for j, d, l in enabled(int(pairing_word), self.cross_terms):
                d_i, d_q = shifted(v_i, d), shifted(v_q, d)
                e_index, e_frac = shifted(index, d + l), shifted(frac, d + l)
                for ver, (identity, banks) in enumerate(snapshots):
                    for b in range(2):
                        use = (version == ver) & (bank == b) & (word == pairing_word)
                        if not use.any() or identity[b]:
                            continue
                        g_i, g_q = interpolate(banks[b][self.depth + j], e_index[use], e_frac[use])
                        acc_i[use] += d_i[use] * g_i - d_q[use] * g_q
                        acc_q[use] += d_i[use] * g_q + d_q[use] * g_i

        u_i, u_q, clipped = round_saturate(acc_i, acc_q)
        keep = np.asarray(valid, dtype=bool)
        return np.where(keep, u_i, 0), np.where(keep, u_q, 0), bank, clipped & keep
