"""The capture of the observation note in samples: switch, trigger, window and aborts."""

OK = 0
CAPTURE_ABORT = 10
TIMEOUT = 14

OBS_BITS = 14
HALF_BITS = 2 * OBS_BITS


def capture_margin(cross_terms):
    return 140 if cross_terms else 136


def observation_word(sample):
    """The 28-bit {q, i} ADC sample as the memory holds it, each part sign-extended to 16 bits."""
    def extend(value):
        value &= (1 << OBS_BITS) - 1
        return value | 0xC000 if value >> (OBS_BITS - 1) else value

    return extend(sample >> OBS_BITS) << 16 | extend(sample)


class ShortLog(Exception):
    """The job outlasts the cycles logged so far."""


class Cycle:
    """Inputs of the unit in one clock cycle, as the bench drove them."""

    def __init__(self, taps, tdd, tdata, tdest, tvalid, plim, wide, flush):
        self.taps = taps
        self.tdd = tdd
        self.tdata = tdata
        self.tdest = tdest
        self.tvalid = tvalid
        self.plim = plim
        self.wide = wide
        self.flush = flush


class Switch:
    """Receiver position: orx_sel, orx_en, orx_wide and whether the selected pair changed mode."""

    def __init__(self):
        self.sel = 0
        self.enabled = 0
        self.wide = 0
        self.flushed = False
        self.pending = False  # orx_en rises after its low cycle

    def position(self):
        return self.sel, self.enabled, self.wide

    def needs_switch(self, channel, wide, flush_now):
        return not (self.enabled and self.sel == channel and self.wide == wide and not self.flushed
                    and not flush_now >> self.sel & 1)

    def wide_switch(self, channel, wide, flush_now):
        """A switch that involves wide mode spends one cycle with orx_en low before settling."""
        return self.needs_switch(channel, wide, flush_now) and bool(
            self.wide or wide or self.flushed or flush_now >> self.sel & 1)


class Result:
    def __init__(self, done, status, ref=None, obs=None, switched=False, settle_end=None):
        self.done = done
        self.status = status
        self.ref = ref
        self.obs = obs
        self.switched = switched
        self.settle_end = settle_end  # last cycle of settling, or None


def capture(log, accept, channel, length, trig_tdd, delay, settle, switched, wait_timeout,
            cross_terms=True, wide_switch=False):
    """One capture job accepted in cycle accept, with every input taken from log[cycle]."""
    wide = bool(log[accept].wide >> channel & 1)
    words = length + capture_margin(cross_terms)
    # A wide switch adds the cycle with orx_en low ahead of the settling.
    low = 1 if wide_switch else 0
    start = accept + 1 + low + (settle if switched else 0)
    settle_end = accept + low + settle if switched and (settle or low) else None

    def at(cycle):
        if cycle >= len(log):
            raise ShortLog(cycle)
        return log[cycle]

    def tripped(cycle):
        return at(cycle).plim >> channel & 1

    # TRIGGER
    cycle = accept + 1
    while cycle < start:
        if tripped(cycle):
            return Result(cycle + 1, CAPTURE_ABORT, switched=switched, settle_end=settle_end)
        cycle += 1
    while True:
        if trig_tdd and cycle - start >= wait_timeout:
            return Result(cycle + 1, TIMEOUT, switched=switched, settle_end=settle_end)
        if tripped(cycle):
            return Result(cycle + 1, CAPTURE_ABORT, switched=switched, settle_end=settle_end)
        if not trig_tdd or at(cycle).tdd >> channel & 1:
            break
        cycle += 1
    first = cycle

    # WINDOW
    # Narrow: one sample per cycle. Wide: sample 2t of the transmitter on lane 2k and 2t + 1 on
    # lane 2k + 1 (reference), in the low and the high half of the beat (observation).
    step = 2 if wide else 1
    ref_samples = {}
    obs_samples = {}
    for a in range(words):
        beat, lane = divmod(step * first + a, step)
        ref_samples[a] = (beat, lane)
        beat, half = divmod(step * first + a + delay, step)
        obs_samples[a] = (beat, half)
    ref_beats = {beat for beat, _ in ref_samples.values()}
    obs_beats = {beat for beat, _ in obs_samples.values()}
    last = max(obs_beats | ref_beats)

    for cycle in range(first, last + 1):
        entry = at(cycle)
        fault = tripped(cycle)
        fault |= cycle in ref_beats and not entry.tdd >> channel & 1
        fault |= cycle in obs_beats and not (entry.tvalid and entry.tdest == channel)
        if fault:
            return Result(cycle + 1, CAPTURE_ABORT, switched=switched, settle_end=settle_end)

    ref = [log[beat].taps[channel + lane] for beat, lane in (ref_samples[a] for a in range(words))]
    obs = [observation_word(log[beat].tdata >> (HALF_BITS * half))
           for beat, half in (obs_samples[a] for a in range(words))]
    return Result(last + 1, OK, ref, obs, switched=switched, settle_end=settle_end)
