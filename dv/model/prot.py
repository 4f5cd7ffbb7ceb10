import numpy as np

GAIN_ONE = 16


class Protection:
    """TDD gating, output gain and the saturation count, with the power limit disabled."""

    def reset(self):
        pass

    def run(self, u_i, u_q, valid, tdd, clipped):
        keep = np.asarray(valid, dtype=bool) & np.asarray(tdd, dtype=bool)
        o_i = np.where(keep, u_i, 0)
        o_q = np.where(keep, u_q, 0)
        o_i = (o_i * GAIN_ONE + 8) >> 4
        o_q = (o_q * GAIN_ONE + 8) >> 4
        return o_i, o_q, int(np.count_nonzero(clipped & np.asarray(valid, dtype=bool)))
