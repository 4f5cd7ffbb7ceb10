from dataclasses import dataclass

import numpy as np

from . import cfr as cfr_model
from .build import CFR_STAGES, LAT_EGRESS, LAT_INGRESS, LAT_LUT, LAT_MAG, LAT_PROT, lat_mpoly
from .channel import ChannelModel, Expected

LANES = 2
LAT_CFR_STAGE_WIDE = 29
LAT_CFR_WIDE = CFR_STAGES * LAT_CFR_STAGE_WIDE


def lat_total_wide(cross_terms):
    return LAT_INGRESS + LAT_CFR_WIDE + LAT_LUT + lat_mpoly(cross_terms) + LAT_PROT + LAT_EGRESS


def lut_read_offset_wide():
    return LAT_INGRESS + LAT_CFR_WIDE + LAT_MAG


def poly_read_offset_wide():
    return LAT_INGRESS + LAT_CFR_WIDE + LAT_LUT + LAT_MAG


def pair_lanes(pair):
    return LANES * pair, LANES * pair + 1


def interleave(even, odd):
    """Combined sequence of two lanes, entry 2t from the even lane and 2t+1 from the odd one."""
    out = np.empty(2 * len(even), dtype=np.int64)
    out[0::2] = even
    out[1::2] = odd
    return out


@dataclass
class Segment:
    start: int
    end: int  # one past the last cycle; the last cycle is a reset or flush edge unless end is the run end
    wide: bool
    origin: str  # "run", "reset" or "flush"


class PairModel:
    """Channels 2k and 2k+1 as two narrow channels or as one wide transmitter, on the cycle axis.

    In wide mode the lanes' samples are interleaved into one sequence and run through the narrow
    units at one sample per entry; events of channel 2k act on the pair and those of 2k+1 are ignored.
    A flush at cycle f (the cycle after the access phase of an accepted WIDE_MODE change) drops
    the samples of cycles up to f and restarts both lanes from reset state in the new mode, with
    the settings kept and the pulses back to the unit impulse.
    """

    def __init__(self, build, pair, wide=False, cfg_resets=True):
        self.build = build
        self.pair = pair
        self.lanes = [ChannelModel(build, cfg_resets) for _ in range(LANES)]
        self.wide = wide
        self.cfg_resets = cfg_resets
        self.latency_wide = lat_total_wide(build.cross_terms)

    # SETTINGS
    def configure(self, channel, thresholds, windows, pulses=None):
        lane = channel - LANES * self.pair
        self.lanes[lane].configure(thresholds, windows, pulses)
        if self.wide and lane == 0 and pulses is not None:
            self.lanes[1].configure(self.lanes[1].settings.thresholds, self.lanes[1].settings.windows, pulses)

    def _restart(self, keep_settings):
        for lane in self.lanes:
            settings = lane.settings
            lane._reset()
            if keep_settings:
                lane.settings = settings

    # RUN
    def segments(self, stim, flushes):
        n = stim.cycles
        rst_n = np.asarray(stim.rst_n, dtype=np.int64)
        cuts = []
        for k in np.nonzero(rst_n == 0)[0]:
            cuts.append((int(k), "reset", False))
        for cycle, wide in flushes:
            cuts.append((int(cycle), "flush", bool(wide)))
        cuts.sort()
        out = []
        if rst_n[0] == 1:
            start, wide, origin = 0, self.wide, "run"
        else:
            start, wide, origin = None, False, "reset"
        for cycle, kind, wide_next in cuts:
            if start is not None and cycle >= start:
                out.append(Segment(start, cycle + 1, wide, origin))
            if kind == "reset":
                if cycle + 1 < n and rst_n[cycle + 1] == 1:
                    start, wide, origin = cycle + 1, False, "reset"
                else:
                    start = None
            else:
                start, wide, origin = cycle + 1, wide_next, "flush"
        if start is not None and start < n:
            out.append(Segment(start, n, wide, origin))
        return out

    def run(self, stim, flushes=()):
        """Expected port values of both lanes; flushes are (cycle A+1, new mode) pairs."""
        n = stim.cycles
        rst_n = np.asarray(stim.rst_n, dtype=np.int64)
        before = np.concatenate([[1 if rst_n[0] == 1 else 0], rst_n[:-1]])
        tready = (rst_n & before).astype(np.int64)
        channels = pair_lanes(self.pair)
        accepted = {c: (stim.valid[:, c] & tready).astype(np.int64) for c in channels}

        results = []
        for _ in channels:
            result = Expected(
                tready.copy(), np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64),
                np.zeros(n, dtype=np.int64), np.zeros(n, dtype=bool),
                np.full(n, -1, dtype=np.int64), np.full(n, -1, dtype=np.int64),
            )
            for name in ("prot_i", "prot_q", "prot_valid", "prot_tdd"):
                setattr(result, name, np.zeros(n, dtype=np.int64))
            results.append(result)
        resets = np.nonzero(rst_n == 0)[0]
        for result in results:
            if rst_n[0] == 1:
                result.checked[:] = True
            else:
                result.checked[resets[0] + 1:] = True

        self.last_segments = self.segments(stim, flushes)
        for segment in self.last_segments:
            if segment.origin == "reset":
                self._restart(keep_settings=not self.cfg_resets)
            elif segment.origin == "flush":
                self._restart(keep_settings=True)
            self.wide = segment.wide
            if segment.wide:
                self._wide_segment(stim, segment, accepted, results)
            else:
                for lane, channel in enumerate(channels):
                    events = sorted(((c, kind, payload) for c, ch, kind, payload in stim.events if ch == channel),
                                    key=lambda e: e[0])
                    self.lanes[lane]._segment(stim, channel, segment.start, segment.end, accepted[channel],
                                              events, results[lane])
        return results

    def _wide_segment(self, stim, segment, accepted, results):
        n = stim.cycles
        start, end = segment.start, segment.end
        beats = end - start
        even, odd = pair_lanes(self.pair)
        unit = self.lanes[0]
        entries_n = LANES * beats

        valid = np.repeat(accepted[even][start:end], LANES)
        tdd = np.repeat(stim.tdd[start:end, even], LANES)
        raw_i = interleave(stim.i[start:end, even], stim.i[start:end, odd])
        raw_q = interleave(stim.q[start:end, even], stim.q[start:end, odd])

        events = sorted(((c, kind, payload) for c, ch, kind, payload in stim.events
                         if ch == even and start <= c < end), key=lambda e: e[0])

        # Arms and disarms take the whole beat of their cycle
        arms = {}
        disarms = set()
        for c, kind, payload in events:
            beat = LANES * (c - start)
            if kind == "arm":
                disarms.add(beat)
                arms[beat + 1] = payload
            elif kind == "disarm":
                disarms.update((beat, beat + 1))
        ingress = unit.ingress
        marks = ingress.run(np.arange(entries_n), valid, raw_i, raw_q, tdd, arms, disarms)

        # CFR SETTINGS AND PULSES
        thresholds = np.zeros((CFR_STAGES, entries_n), dtype=np.int64)
        windows = np.zeros((CFR_STAGES, entries_n), dtype=np.int64)
        for stage in range(CFR_STAGES):
            thresholds[stage, :] = unit.settings.thresholds[stage]
            windows[stage, :] = unit.settings.windows[stage]
        for c, kind, payload in events:
            if kind == "cfr":
                th, win = payload
                for stage in range(CFR_STAGES):
                    thresholds[stage, LANES * (c - start):] = th[stage]
                    windows[stage, LANES * (c - start):] = win[stage]
                unit.configure(th, win)
            elif kind == "pulse":
                stage, taps = payload
                unit.pulses[stage].write(taps)

        y_i, y_q = marks.i, marks.q
        skipped = 0
        for stage in range(CFR_STAGES):
            y_i, y_q, stage_skipped = cfr_model.cfr_stage(
                y_i, y_q, marks.valid, thresholds[stage], windows[stage], unit.pulses[stage].pulse())
            skipped += stage_skipped

        # TABLE EVENTS, AT THE FIRST BEAT THAT READS AFTER THEM
        lut_read = lut_read_offset_wide()
        poly_read = poly_read_offset_wide()
        lut_ops = []
        poly_ops = []

        def entry(beat):
            return LANES * (beat - start)

        for c, kind, payload in events:
            if kind == "table":
                stage, table = payload
                last = c + sum(len(nodes) for nodes in table) - 1
                if stage == 0:
                    poly_ops.append((entry(last + 2 - poly_read), "write", table))
                else:
                    lut_ops.append((entry(last + 2 - lut_read), "write", table))
            elif kind == "nodes":
                stage, words = payload
                last = c + len(words) - 1
                if stage == 0:
                    poly_ops.append((entry(last + 2 - poly_read), "nodes", words))
                else:
                    lut_ops.append((entry(last + 2 - lut_read), "nodes", words))
            elif kind == "rewrite":
                stage, table = payload
                word = [(0, 0, *table[0][0])]
                if stage == 0:
                    poly_ops.append((entry(c + 2 - poly_read), "nodes", word))
                else:
                    lut_ops.append((entry(c + 2 - lut_read), "nodes", word))
            elif kind == "pairing":
                poly_ops.append((entry(c + 2 - poly_read), "pairing", payload))
            elif kind == "clear":
                lut_ops.append((entry(c + 1 - lut_read), "clear", None))
                poly_ops.append((entry(c + 1 - poly_read), "clear", None))

        v_i, v_q, lut_banks, lut_clip = unit.lut.run(y_i, y_q, marks.valid, marks.swap_lut, lut_ops)
        u_i, u_q, poly_banks, poly_clip = unit.poly.run(v_i, v_q, marks.valid, marks.swap_poly, poly_ops)
        o_i, o_q, saturated = unit.prot.run(u_i, u_q, marks.valid, marks.tdd, lut_clip | poly_clip)

        results[0].skipped += skipped
        results[0].saturated += saturated
        results[0].lut_last_node += unit.lut.last_node_hits
        results[0].poly_last_node += unit.poly.last_node_hits

        # LANE TAGS: an odd tagged entry flips the even lane in the next cycle, valid or gap
        for e in np.nonzero(marks.swap_lut | marks.swap_poly)[0]:
            e = int(e)
            lut, poly = int(marks.swap_lut[e]), int(marks.swap_poly[e])
            beat = start + e // LANES
            if e % LANES == 0:
                results[0].swaps.append((beat, lut, poly))
                results[1].swaps.append((beat, lut, poly))
            else:
                results[1].swaps.append((beat, lut, poly))
                if beat + 1 < end:
                    results[0].swaps.append((beat + 1, lut, poly))

        # PORT TIMING
        latency = self.latency_wide
        for e in range(entries_n):
            cycle = start + e // LANES
            out = cycle + latency
            if out >= n:
                break
            if end < n and out > end - 1:
                continue
            result = results[e % LANES]
            result.valid[out] = marks.valid[e]
            result.i[out] = o_i[e]
            result.q[out] = o_q[e]
            if marks.valid[e]:
                result.entry_lut_bank[cycle] = lut_banks[e]
                result.entry_poly_bank[cycle] = poly_banks[e]


# POWER LIMIT ON THE POSITION AXIS
# The sample of lane L in cycle c sits at position 2c + L, gap beats included.
WIDE_GAIN_LEAD = 8
WIDE_POWER_DELAY = 4
WIDE_TRIP_DELAY = 11


def positions(even, odd):
    """Per-cycle values of the two lanes on the position axis."""
    return interleave(even, odd)


def lanes_of(values):
    return values[0::2], values[1::2]


class WidePowerLimit:
    """The narrow limiter on the position axis with the wide block, trip and ramp numbers.

    Blocks start at even positions, b = 0 acts as b = 1, and a clear acts at the even position of
    its cycle. Powers are given on the limiter axis, four positions after their output.
    """

    def __init__(self, threshold, block_log2, enable=True, origin=0):
        self.threshold = int(threshold)
        self.block_log2 = max(int(block_log2), 1)
        self.enable = enable
        self.origin = origin

    def run(self, powers, clears=()):
        from .prot import GAIN_ONE, WINDOW_BLOCKS

        n = len(powers)
        block = 1 << self.block_log2
        limit = self.threshold << (self.block_log2 + 4)
        clears = sorted(clears)
        trip = np.zeros(n, dtype=bool)
        level = np.zeros(n, dtype=np.int64)
        gain = GAIN_ONE
        tripped = False
        pending = None
        start = self.origin
        blocks = []
        acc = 0
        fill = 0
        clear_index = 0
        for p in range(n):
            if clear_index < len(clears) and clears[clear_index] == p:
                clear_index += 1
                tripped = False
                pending = None
                blocks = []
                acc = 0
                fill = 0
                start = p
            if pending is not None and pending <= p:
                tripped = True
                pending = None
            trip[p] = tripped
            level[p] = gain
            gain = max(gain - 1, 0) if tripped else min(gain + 1, GAIN_ONE)

            if p < start:
                continue
            acc += int(powers[p])
            fill += 1
            if fill == block:
                blocks.append(acc)
                blocks = blocks[-WINDOW_BLOCKS:]
                if self.enable and not tripped and pending is None and sum(blocks) > limit:
                    pending = p + WIDE_TRIP_DELAY
                acc = 0
                fill = 0
        return trip, level


def limited_lanes(base_even, base_odd, level):
    """tx_out of both lanes from their full-gain output and the level of every position."""
    from .prot import scale

    n = len(level)
    out = positions(base_even, base_odd)
    index = np.clip(np.arange(n) - WIDE_GAIN_LEAD, 0, n - 1)
    scaled = scale(out, level[index])
    return lanes_of(scaled)


def limiter_powers(even_i, even_q, even_valid, odd_i, odd_q, odd_valid):
    """Power reaching the limiter at every position, from both lanes' tx_out at full gain."""
    from .prot import power

    out = positions(power(even_i, even_q, even_valid), power(odd_i, odd_q, odd_valid))
    powers = np.zeros(len(out), dtype=np.int64)
    powers[WIDE_POWER_DELAY:] = out[:len(out) - WIDE_POWER_DELAY]
    return powers
