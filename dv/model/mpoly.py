import numpy as np

from .build import FRAC_ONE, POLY_NODES
from .lut import BankedTable, interpolate, round_saturate
from .mag import envelope


class PolyStage:
    """Memory polynomial as one interpolated 64-node table per delay tap."""

    def __init__(self, depth):
        self.depth = depth
        self.table = BankedTable(depth, POLY_NODES)

    def reset(self):
        self.table.reset()

    def run(self, v_i, v_q, valid, swap, ops):
        m = len(v_i)
        bank, version, snapshots = self.table.selects(swap, ops)
        index, frac = envelope(v_i, v_q, POLY_NODES)
        self.last_node_hits = int(np.count_nonzero((frac == FRAC_ONE) & np.asarray(valid, dtype=bool)))
        acc_i = np.zeros(m, dtype=np.int64)
        acc_q = np.zeros(m, dtype=np.int64)
        for tap in range(self.depth):
            d_i = np.concatenate([np.zeros(tap, dtype=np.int64), v_i[:m - tap]])
            d_q = np.concatenate([np.zeros(tap, dtype=np.int64), v_q[:m - tap]])
            d_index = np.concatenate([np.zeros(tap, dtype=np.int64), index[:m - tap]])
            d_frac = np.concatenate([np.zeros(tap, dtype=np.int64), frac[:m - tap]])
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
        u_i, u_q, clipped = round_saturate(acc_i, acc_q)
        keep = np.asarray(valid, dtype=bool)
        return np.where(keep, u_i, 0), np.where(keep, u_q, 0), bank, clipped & keep
