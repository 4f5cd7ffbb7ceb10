import numpy as np

GAIN_ONE = 16
GAIN_LEAD = 4  # tx_out cycle minus the cycle whose gain level scales the sample
POWER_DELAY = 2  # tx_out to the limiter
TRIP_DELAY = 6  # last power of a block to plim_trip
WINDOW_BLOCKS = 16
METER_BASE_LOG2 = 8


def gate(u_i, u_q, valid, tdd):
    """First register: zero for a sample with its valid bit or its tdd flag low."""
    keep = np.asarray(valid, dtype=bool) & np.asarray(tdd, dtype=bool)
    return np.where(keep, u_i, 0).astype(np.int64), np.where(keep, u_q, 0).astype(np.int64)


def scale(x, level):
    return (np.asarray(x, dtype=np.int64) * np.asarray(level, dtype=np.int64) + 8) >> 4


def power(i, q, valid=None):
    p = np.asarray(i, dtype=np.int64) ** 2 + np.asarray(q, dtype=np.int64) ** 2
    if valid is not None:
        p = np.where(np.asarray(valid, dtype=bool), p, 0)
    return p


class Protection:
    """TDD gating, output gain and the saturation count, with the power limit disabled."""

    def reset(self):
        pass

    def run(self, u_i, u_q, valid, tdd, clipped):
        o_i, o_q = gate(u_i, u_q, valid, tdd)
        o_i = scale(o_i, GAIN_ONE)
        o_q = scale(o_q, GAIN_ONE)
        return o_i, o_q, int(np.count_nonzero(clipped & np.asarray(valid, dtype=bool)))


class PowerLimit:
    """Block powers, the 16-block window, the trip and the gain level, on one cycle axis.

    Cycle c of the axis is the cycle in which the limiter sees a power. The caller gives the power
    that reaches the limiter in every cycle with the gain of one, and the cycles in which a clear
    acts. Because the limiter trips from the output and stays tripped until a clear, the gain
    reduction after a trip never changes when it tripped.
    """

    def __init__(self, threshold, block_log2, enable=True, origin=0):
        self.threshold = int(threshold)
        self.block_log2 = int(block_log2)
        self.enable = enable
        self.origin = origin  # first cycle of the first block

    def run(self, powers, clears=()):
        """Trip flag and gain level per cycle of the axis."""
        n = len(powers)
        block = 1 << self.block_log2
        limit = self.threshold << (self.block_log2 + 4)
        clears = sorted(clears)
        trip = np.zeros(n, dtype=bool)
        level = np.zeros(n, dtype=np.int64)
        gain = GAIN_ONE
        tripped = False
        pending = []  # cycles at which plim_trip rises
        start = self.origin
        blocks = []
        acc = 0
        fill = 0
        clear_index = 0
        for c in range(n):
            if clear_index < len(clears) and clears[clear_index] == c:
                clear_index += 1
                tripped = False
                pending = []
                blocks = []
                acc = 0
                fill = 0
                start = c
            if pending and pending[0] <= c:
                tripped = True
                pending = []
            trip[c] = tripped
            level[c] = gain
            if tripped:
                gain = max(gain - 1, 0)
            else:
                gain = min(gain + 1, GAIN_ONE)

            if c < start:
                continue
            acc += int(powers[c])
            fill += 1
            if fill == block:
                blocks.append(acc)
                blocks = blocks[-WINDOW_BLOCKS:]
                if self.enable and not tripped and sum(blocks) > limit and not pending:
                    pending.append(c + TRIP_DELAY)
                acc = 0
                fill = 0
        return trip, level


def meter(powers, meter_log2):
    """Latched meter value of one full window of powers."""
    return int(np.sum(np.asarray(powers, dtype=np.int64))) >> (meter_log2 + METER_BASE_LOG2)
