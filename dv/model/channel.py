from dataclasses import dataclass, field

import numpy as np

from . import cfr as cfr_model
from .build import CFR_STAGES, LAT_CFR, LAT_INGRESS, LAT_LUT, LAT_MAG, SAMPLE_ONE, Build, simulated_build
from .ingress import Ingress
from .lut import GainTable
from .mpoly import PolyStage
from .prot import Protection

CFR_THRESHOLD_RESET = SAMPLE_ONE
CFR_WINDOW_RESET = 4

# Cycles from the presentation of a sample to the cycle in which its stage reads its table. A table
# write is seen by reads from two cycles after its last word. The cycle in which CLEAR acts is not
# specified, so tests leave a margin around it. The look-ahead of the cross terms delays the output,
# not the read, so the polynomial read and its bank select are the same in every build.
LUT_READ_OFFSET = LAT_INGRESS + LAT_CFR + LAT_MAG


def poly_read_offset(build):
    return LAT_INGRESS + LAT_CFR + LAT_LUT + LAT_MAG


POLY_READ_OFFSET = poly_read_offset(simulated_build())


@dataclass
class Expected:
    """Expected port values of one channel, indexed by cycle like the stimulus."""

    tready: np.ndarray
    valid: np.ndarray
    i: np.ndarray
    q: np.ndarray
    checked: np.ndarray  # cycles whose output the model defines
    entry_lut_bank: np.ndarray = None  # bank each presented sample read, -1 when lost
    entry_poly_bank: np.ndarray = None
    skipped: int = 0
    saturated: int = 0
    swaps: list = field(default_factory=list)
    lut_last_node: int = 0  # valid samples that read node N-1 exactly
    poly_last_node: int = 0
    prot_i: np.ndarray = None  # hdp_prot input of each presented sample, before gating
    prot_q: np.ndarray = None
    prot_valid: np.ndarray = None
    prot_tdd: np.ndarray = None


@dataclass
class CfrSettings:
    thresholds: list = field(default_factory=lambda: [CFR_THRESHOLD_RESET] * CFR_STAGES)
    windows: list = field(default_factory=lambda: [CFR_WINDOW_RESET] * CFR_STAGES)


class ChannelModel:
    """Transaction model of one transmitter from s_axis_tx to tx_out, at the fixed latency.

    cfg_resets is true when the CFR settings come from the registers, which reset returns to
    disabled; with forced settings they survive a reset.
    """

    def __init__(self, build: Build, cfg_resets=True):
        self.build = build
        self.cfg_resets = cfg_resets
        self.ingress = Ingress()
        self.lut = GainTable(build.lut_nodes)
        self.poly = PolyStage(build.memory_depth, build.cross_terms)
        self.prot = Protection()
        self.settings = CfrSettings()
        self.pulses = [cfr_model.CfrStageState() for _ in range(CFR_STAGES)]

    def configure(self, thresholds, windows, pulses=None):
        """Settings written before traffic, by either route."""
        self.settings = CfrSettings(list(thresholds), list(windows))
        if pulses is not None:
            for stage, taps in enumerate(pulses):
                if taps is not None:
                    self.pulses[stage].write(taps)

    def _reset(self):
        self.ingress.reset()
        self.lut.reset()
        self.poly.reset()
        self.prot.reset()
        for state in self.pulses:
            state.identity = True
        if self.cfg_resets:
            self.settings = CfrSettings()

    def run(self, stim, channel):
        n = stim.cycles
        rst_n = np.asarray(stim.rst_n, dtype=np.int64)
        # Ready is low in every reset cycle and rises in the cycle after the first edge that samples
        # rst_n high.
        before = np.concatenate([[1 if rst_n[0] == 1 else 0], rst_n[:-1]])
        tready = (rst_n & before).astype(np.int64)
        accepted = (stim.valid[:, channel] & tready).astype(np.int64)

        events = sorted(
            ((c, kind, payload) for c, ch, kind, payload in stim.events if ch == channel),
            key=lambda e: e[0],
        )

        out_valid = np.zeros(n, dtype=np.int64)
        out_i = np.zeros(n, dtype=np.int64)
        out_q = np.zeros(n, dtype=np.int64)
        checked = np.zeros(n, dtype=bool)
        lut_bank = np.full(n, -1, dtype=np.int64)
        poly_bank = np.full(n, -1, dtype=np.int64)
        result = Expected(tready, out_valid, out_i, out_q, checked, lut_bank, poly_bank)
        result.prot_i = np.zeros(n, dtype=np.int64)
        result.prot_q = np.zeros(n, dtype=np.int64)
        result.prot_valid = np.zeros(n, dtype=np.int64)
        result.prot_tdd = np.zeros(n, dtype=np.int64)

        # A stimulus that starts out of reset follows a reset and at least the latency in idle cycles, and
        # keeps the settings configured since; otherwise outputs are known from its first reset on.
        resets = np.nonzero(rst_n == 0)[0]
        starts = [k + 1 for k in resets if k + 1 < n and rst_n[k + 1] == 1]
        if rst_n[0] == 1:
            checked[:] = True
            self._segment(stim, channel, 0, int(resets[0]) + 1 if len(resets) else n,
                          accepted, events, result)
        else:
            checked[resets[0] + 1:] = True
        for start in starts:
            self._reset()
            later = resets[resets >= start]
            end = int(later[0]) + 1 if len(later) else n
            self._segment(stim, channel, start, end, accepted, events, result)
        return result

    def _segment(self, stim, channel, start, end, accepted, events, result):
        cycles = np.arange(start, end)
        seg_events = [(c, kind, payload) for c, kind, payload in events if start <= c < end]
        arms = {c: payload for c, kind, payload in seg_events if kind == "arm"}
        disarms = {c for c, kind, _ in seg_events if kind == "disarm"}

        entries = self.ingress.run(
            cycles,
            accepted[start:end],
            stim.i[start:end, channel],
            stim.q[start:end, channel],
            stim.tdd[start:end, channel],
            arms,
            disarms,
        )

        # CFR settings and pulses, applied to samples presented from the event cycle on
        m = len(cycles)
        thresholds = np.zeros((CFR_STAGES, m), dtype=np.int64)
        windows = np.zeros((CFR_STAGES, m), dtype=np.int64)
        for stage in range(CFR_STAGES):
            thresholds[stage, :] = self.settings.thresholds[stage]
            windows[stage, :] = self.settings.windows[stage]
        for c, kind, payload in seg_events:
            if kind == "cfr":
                th, win = payload
                for stage in range(CFR_STAGES):
                    thresholds[stage, c - start:] = th[stage]
                    windows[stage, c - start:] = win[stage]
                self.settings = CfrSettings(list(th), list(win))
            elif kind == "pulse":
                stage, taps = payload
                self.pulses[stage].write(taps)

        y_i, y_q = entries.i, entries.q
        for stage in range(CFR_STAGES):
            y_i, y_q, skipped = cfr_model.cfr_stage(
                y_i, y_q, entries.valid, thresholds[stage], windows[stage],
                self.pulses[stage].pulse(),
            )
            result.skipped += skipped

        # ACTUATOR, WITH TABLE EVENTS AT THE SAMPLE THAT READS AFTER THEM
        lut_ops = []
        poly_ops = []
        poly_read = poly_read_offset(self.build)
        for c, kind, payload in seg_events:
            if kind == "table":
                stage, table = payload
                last = c + sum(len(nodes) for nodes in table) - 1
                read = poly_read if stage == 0 else LUT_READ_OFFSET
                (poly_ops if stage == 0 else lut_ops).append((last + 2 - read - start, "write", table))
            elif kind == "nodes":
                # a part of a bank, seen as one write at its last word
                stage, words = payload
                read = poly_read if stage == 0 else LUT_READ_OFFSET
                (poly_ops if stage == 0 else lut_ops).append((c + len(words) + 1 - read - start, "nodes", words))
            elif kind == "rewrite":
                # first word of a bank that already holds this table, which leaves the bank identity
                stage, table = payload
                read = poly_read if stage == 0 else LUT_READ_OFFSET
                word = [(0, 0, *table[0][0])]
                (poly_ops if stage == 0 else lut_ops).append((c + 2 - read - start, "nodes", word))
            elif kind == "pairing":
                poly_ops.append((c + 2 - poly_read - start, "pairing", payload))
            elif kind == "clear":
                lut_ops.append((c + 1 - LUT_READ_OFFSET - start, "clear", None))
                poly_ops.append((c + 1 - poly_read - start, "clear", None))

        v_i, v_q, lut_banks, lut_clip = self.lut.run(y_i, y_q, entries.valid, entries.swap_lut, lut_ops)
        u_i, u_q, poly_banks, poly_clip = self.poly.run(
            v_i, v_q, entries.valid, entries.swap_poly, poly_ops
        )
        o_i, o_q, saturated = self.prot.run(u_i, u_q, entries.valid, entries.tdd, lut_clip | poly_clip)
        result.prot_i[start:end] = u_i
        result.prot_q[start:end] = u_q
        result.prot_valid[start:end] = entries.valid
        result.prot_tdd[start:end] = entries.tdd
        result.saturated += saturated
        result.lut_last_node += self.lut.last_node_hits
        result.poly_last_node += self.poly.last_node_hits

        # PORT TIMING: a sample presented in cycle k leaves in k + latency unless a reset edge
        # falls in between, and every register is zero after a reset edge
        n = len(result.valid)
        latency = self.build.latency
        lost_after = end - 1  # last cycle of the segment is its reset edge, or the stimulus end
        for k in np.nonzero(entries.swap_lut | entries.swap_poly)[0]:
            result.swaps.append((start + int(k), int(entries.swap_lut[k]), int(entries.swap_poly[k])))
        for k in range(m):
            cycle = start + k
            out = cycle + latency
            if out >= n:
                break
            if end < n and out > lost_after:
                continue
            result.valid[out] = entries.valid[k]
            result.i[out] = o_i[k]
            result.q[out] = o_q[k]
            if entries.valid[k]:
                result.entry_lut_bank[cycle] = lut_banks[k]
                result.entry_poly_bank[cycle] = poly_banks[k]
