from dataclasses import dataclass

import numpy as np

AT_NOW = 0
AT_SAMPLE = 1
AT_NEXT_TDD = 2

INDEX_MASK = (1 << 32) - 1


@dataclass
class Arm:
    at: int
    lut: bool
    poly: bool
    sample: int = 0


@dataclass
class Entries:
    """Samples as they leave the input register, one per cycle of presentation."""

    i: np.ndarray
    q: np.ndarray
    valid: np.ndarray
    tdd: np.ndarray
    swap_lut: np.ndarray
    swap_poly: np.ndarray
    index: np.ndarray  # valid-sample index of the entry, -1 for a gap


class Ingress:
    """Input register, valid-sample index and commit tagger of one channel."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.next_index = 0
        self.arm = None
        self.last_tdd = 0

    def run(self, cycles, accepted, i, q, tdd, arms, disarms=()):
        """Process cycles in order; arms maps the cycle of an arm pulse to its Arm.

        An arm pulse in cycle a takes effect from cycle a + 1. The cycle of an arm or disarm pulse
        never carries a tag.
        """
        n = len(cycles)
        out = Entries(
            i=np.where(accepted, i, 0).astype(np.int64),
            q=np.where(accepted, q, 0).astype(np.int64),
            valid=np.asarray(accepted, dtype=np.int64),
            tdd=np.asarray(tdd, dtype=np.int64),
            swap_lut=np.zeros(n, dtype=np.int64),
            swap_poly=np.zeros(n, dtype=np.int64),
            index=np.full(n, -1, dtype=np.int64),
        )
        for k, cycle in enumerate(cycles):
            pulse = cycle in arms or cycle in disarms
            if pulse:
                self.arm = None

            tagged = False
            if self.arm is not None:
                if self.arm.at == AT_NOW:
                    tagged = True
                elif self.arm.at == AT_SAMPLE:
                    tagged = bool(accepted[k]) and self.next_index == (self.arm.sample & INDEX_MASK)
                else:
                    tagged = bool(tdd[k]) and not self.last_tdd
            if tagged:
                out.swap_lut[k] = int(self.arm.lut)
                out.swap_poly[k] = int(self.arm.poly)
                self.arm = None
            if cycle in arms:
                self.arm = arms[cycle]

            if accepted[k]:
                out.index[k] = self.next_index
                self.next_index = (self.next_index + 1) & INDEX_MASK
            self.last_tdd = int(tdd[k])
        return out
