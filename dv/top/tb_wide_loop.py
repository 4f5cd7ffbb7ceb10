import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, ValueChange

from model import align, control, pa
from model.build import LAT_EGRESS, LAT_INGRESS, LAT_LUT, LAT_PROT, lat_mpoly, simulated_build
from tb_loop import (OBS_MASK, OBS_WORD_W, TB_DELAY, AdaptingChannel, Loop, Source, as_int,
                     obs_memory_word, tdd_off)

LAT_CFR_STAGE_WIDE = 29
LAT_TAP_WIDE = LAT_INGRESS + 2 * LAT_CFR_STAGE_WIDE  # input to the reference tap
LAT_TAP_TO_OUT_WIDE = LAT_LUT + lat_mpoly(simulated_build().cross_terms) + LAT_PROT + LAT_EGRESS
LAT_PORT_WIDE = LAT_TAP_WIDE + LAT_TAP_TO_OUT_WIDE

# Reference tap to the observation input in samples of the transmitter. The player delays tx_out by
# TB_DELAY beats, two samples each, and the PA path adds the centre of its delay filter. A pair path
# built with fraction 1.0 delays by one more whole sample, which gives an odd loop delay.
LOOP_DELAY_WIDE = 2 * (LAT_TAP_TO_OUT_WIDE + TB_DELAY) + pa.FractionalDelay.CENTRE
LOOP_DELAY_ODD = LOOP_DELAY_WIDE + 1

REG_WIDE_MODE = 0x054
BUILD_WIDE_BIT = 24
SETTLE = 128


# STIMULUS


def wide_source(channels, pairs_and_signals, narrow=None, length=None):
    """Source whose wide pairs carry a combined sequence, sample 2t on lane 2k and 2t+1 on lane 2k+1.

    pairs_and_signals maps a pair to its combined sequence (even length) and narrow maps a channel to
    its own samples."""
    narrow = narrow or {}
    if length is None:
        length = min([len(s) // 2 for s in pairs_and_signals.values()] + [len(s) for s in narrow.values()])
    source = Source(channels, length)
    for pair, combined in pairs_and_signals.items():
        source.set_channel(2 * pair, combined[0:2 * length:2])
        source.set_channel(2 * pair + 1, combined[1:2 * length:2])
    for channel, samples in narrow.items():
        source.set_channel(channel, samples)
    return source


def combined_input(loop, pair):
    """The pair's combined sequence as the source holds it, one period."""
    source = loop.source
    combined = np.empty(2 * source.length, dtype=complex)
    combined[0::2] = source.x[:, 2 * pair]
    combined[1::2] = source.x[:, 2 * pair + 1]
    return combined


async def write_wide_mode(bench, value, error=False):
    await bench.write(REG_WIDE_MODE, value, error=error)


async def set_loop_delay(bench, channel, delay, settle=SETTLE):
    await bench.write_reg("LOOP_DELAY", delay, channel)
    await bench.write_reg("SETTLE", settle, channel)


# REFERENCE TAP AND OBSERVATION OF A WIDE PAIR


def reference_word(loop, pair, sample):
    """{q, i} on the reference tap of a wide pair, sample 2c + lane of tap cycle c, with CFR disabled."""
    cycle, lane = divmod(sample, 2)
    k = cycle - LAT_TAP_WIDE
    if k < 0:
        return 0
    row = loop.input_index(k)
    source = loop.source
    if not source.valid[row, 2 * pair]:
        return 0
    channel = 2 * pair + lane
    return (int(source.q[row, channel]) & 0xFFFF) << 16 | (int(source.i[row, channel]) & 0xFFFF)


def received(loop, sample):
    """(valid, tdest, ADC word) of sample j of the receiver's combined sequence, half j % 2 of cycle j // 2."""
    cycle, half = divmod(sample, 2)
    valid, tdest, data = loop.obs_sent[cycle]
    return valid, tdest, data >> (OBS_WORD_W * half) & OBS_MASK


def find_wide_start(loop, pair, ref, first_cycle):
    """Tap cycle c0 whose first 16 reference samples are the head of ref."""
    probe = ref[:16]
    for c0 in range(first_cycle, loop.cycle):
        if all(reference_word(loop, pair, 2 * c0 + a) == probe[a] for a in range(len(probe))):
            return c0
    return None


async def read_window(bench, base, count):
    return [await bench.read(base + 4 * a) for a in range(count)]


async def read_wide_capture(bench, loop, pair, length, since, delay, every=1):
    """Both capture memories of a wide capture against the model of the loop.

    Reference word a is sample 2 c0 + a of the tap and observation word a is sample 2 c0 + a + delay of
    the receiver. Every every-th word is read, and the last one. Returns the image (None unless every
    word was read), c0 and a list of differences."""
    width = length + control.CAP_MARGIN
    addresses = sorted(set(range(0, width, every)) | set(range(16)) | {width - 1})
    ref = {a: await bench.read(control.WIN_REF + 4 * a) for a in addresses}
    obs = {a: await bench.read(control.WIN_OBS + 4 * a) for a in addresses}
    c0 = find_wide_start(loop, pair, [ref[a] for a in range(16)], since)
    if c0 is None:
        return None, None, [f"pair {pair}: the reference memory matches no run of the pair's reference tap"]
    errors = []
    bad_ref = [a for a in addresses if ref[a] != reference_word(loop, pair, 2 * c0 + a)]
    if bad_ref:
        errors.append(f"pair {pair}: {len(bad_ref)} of {len(addresses)} reference words differ, first at word "
                      f"{bad_ref[0]}: {ref[bad_ref[0]]:#010x}, model {reference_word(loop, pair, 2 * c0 + bad_ref[0]):#010x}")
    expected = {}
    sent_wrong = []
    for a in addresses:
        valid, tdest, word = received(loop, 2 * c0 + a + delay)
        if not valid or tdest != 2 * pair:
            sent_wrong.append(a)
        expected[a] = obs_memory_word(word)
    if sent_wrong:
        errors.append(f"pair {pair}: observation samples {sent_wrong[:4]} of the window were not sent valid with "
                      f"tag {2 * pair}")
    bad_obs = [a for a in addresses if obs[a] != expected[a]]
    if bad_obs:
        shifts = [s for s in range(-8, 9) if s and all(
            obs[a] == obs_memory_word(received(loop, 2 * c0 + a + delay + s)[2]) for a in addresses[16:48])]
        note = f", the window matches the receiver {shifts[0]} samples off" if shifts else ""
        errors.append(f"pair {pair}: {len(bad_obs)} of {len(addresses)} observation words differ, first at word "
                      f"{bad_obs[0]}: {obs[bad_obs[0]]:#010x}, model {expected[bad_obs[0]]:#010x}{note}")
    image = None
    if every == 1:
        image = align.CaptureImage.from_words([ref[a] for a in range(width)], [obs[a] for a in range(width)], length)
    return image, c0, errors


# ADAPTATION ON A WIDE TRANSMITTER


class WideChannel(AdaptingChannel):
    """Commands of a wide transmitter, addressed as channel 2k, with its captures read through the
    model of the pair."""

    def __init__(self, bench, loop, model, pair, delay=LOOP_DELAY_WIDE, **options):
        super().__init__(bench, loop, model, 2 * pair, **options)
        self.pair = pair
        self.delay = delay

    def hold_tdd_low(self, first, count):
        # Lane 2k+1's flag is ignored while the pair is wide, but the interface asks for it to follow
        tdd_off(self.loop, self.ch, first, count)
        tdd_off(self.loop, self.ch + 1, first, count)

    async def observe(self, length=None, win=None):
        c = self.model.chan[self.ch]
        length = c.last_capture[0] if length is None else length
        win = c.last_win if win is None else win
        image, start, errors = await read_wide_capture(self.bench, self.loop, self.pair, length,
                                                       self.capture_pushed, self.delay, every=1)
        assert not errors, "; ".join(errors)
        result = align.align(image, win, self.corr_len, self.min_peak, self.ep_peak)
        self.capture_start = start
        self.image = image
        if result.status != align.ALIGN_OK:
            self.aligned = None
            self.log.info(f"pair {self.pair} capture at tap cycle {start}: the model finds ALIGN_RANGE")
            return result
        self.aligned = align.stream(image, result)
        self.log.info(f"pair {self.pair} capture at tap cycle {start}: lag {result.lag}, fraction {result.coarse} "
                      f"then {result.mu}, gain {result.gain}, EP {self.model_ep():.3e}")
        return result


def wide_loop(bench, source, drive, pairs, fractions=None, **options):
    """Loop with a PA of its own for every wide pair in pairs, at the same drive as the lanes' PAs."""
    loop = Loop(bench, source, drive, **options)
    fractions = fractions or {}
    adc_scale = options.get("adc_scale", 0.7)
    gain = options.get("gain", 1.0)
    taps = options.get("taps", pa.MEMORY_TAPS)
    for pair in pairs:
        loop.add_wide_pair(pair, drive, fractions.get(pair, 0.0), gain, taps, adc_scale)
    return loop


# OBSERVATION SWITCH


class SwitchMonitor:
    """orx_sel, orx_en and orx_wide as the player sees them: (first loop cycle, sel, en, wide) at every
    change. An output changes at a rising edge, and the player samples it at the next falling edge,
    which is the loop cycle counted at the change."""

    def __init__(self, dut, loop):
        self.dut = dut
        self.loop = loop
        self.events = []
        self.tasks = []

    def state(self):
        dut = self.dut
        return as_int(dut.orx_sel), as_int(dut.orx_en), as_int(dut.orx_wide)

    def start(self):
        self.events.append((self.loop.cycle, *self.state()))
        self.tasks = [cocotb.start_soon(self._watch(signal))
                      for signal in (self.dut.orx_sel, self.dut.orx_en, self.dut.orx_wide)]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def _watch(self, signal):
        while True:
            await ValueChange(signal)
            await ReadOnly()
            state = self.state()
            if state != tuple(self.events[-1][1:]):
                self.events.append((self.loop.cycle, *state))

    def at(self, cycle):
        """(sel, en, wide) in a loop cycle."""
        state = self.events[0][1:]
        for event in self.events:
            if event[0] > cycle:
                break
            state = event[1:]
        return tuple(state)

    def check_switch(self, pushed, c0, last, channel, wide, settle):
        """The switch that a capture pushed in loop cycle pushed needs: orx_en low after the push, then the
        new position and rate with orx_en high for at least settle cycles before the window starts in
        c0, and nothing changed until the window's last observation cycle. Returns a list of faults."""
        errors = []
        label = f"capture of ch{channel} ({'wide' if wide else 'narrow'})"
        if self.at(c0) != (channel, 1, int(wide)):
            errors.append(f"{label}: orx_sel, orx_en, orx_wide {self.at(c0)} at the window start, expected "
                          f"{(channel, 1, int(wide))}")
            return errors
        low = [pushed] if self.at(pushed)[1] == 0 else []
        low += [e[0] for e in self.events if pushed <= e[0] <= c0 and e[2] == 0]
        if not low:
            errors.append(f"{label}: orx_en never went low between the push (cycle {pushed}) and the window")
            return errors
        rises = [e[0] for e in self.events if low[-1] < e[0] <= c0 and e[2] == 1]
        rise = rises[0] if rises else None
        if rise is None:
            errors.append(f"{label}: orx_en did not rise after cycle {low[-1]}")
            return errors
        changes = [e for e in self.events if rise < e[0] <= last]
        if changes:
            errors.append(f"{label}: the switch changed within the capture: {changes[:3]}")
        # Two cycles are left to the register stages between the switch and the window start
        if c0 - rise < settle - 2:
            errors.append(f"{label}: window starts {c0 - rise} cycles after orx_en rose, SETTLE is {settle}")
        return errors

    def switches(self, first, last):
        """Number of times orx_en fell within loop cycles first .. last."""
        count = 0
        previous = self.at(first)[1]
        for event in self.events:
            if first < event[0] <= last:
                if previous == 1 and event[2] == 0:
                    count += 1
                previous = event[2]
        return count


def window_end_cycle(c0, length, delay, wide):
    """Loop cycle of the last observation sample of a capture window."""
    width = length + control.CAP_MARGIN
    if wide:
        return (2 * c0 + width - 1 + delay) // 2
    return c0 + width - 1 + delay


def input_samples(loop, pair, first, last):
    """Combined input {q, i} words of a wide pair for beats first .. last - 1 of the loop, zero in a gap."""
    words = []
    for k in range(first, last):
        row = loop.input_index(k)
        valid = loop.source.valid[row, 2 * pair]
        tdd = loop.tdd_override.get(k, loop.tdd_words[row]) >> (2 * pair) & 1
        for lane in range(2):
            word = loop.words[row] >> (32 * (2 * pair + lane)) & 0xFFFFFFFF
            words.append(word if valid and tdd else 0)
    return words


def output_samples(loop, pair, first, last):
    """tx_out of a wide pair as its combined sequence over loop cycles first .. last - 1."""
    words = []
    for raw in loop.tx_raw[first:last]:
        words.append(raw >> (64 * pair) & 0xFFFFFFFF)
        words.append(raw >> (64 * pair + 32) & 0xFFFFFFFF)
    return words


def pair_output(loop, pair, first, last):
    """PA output of a wide pair for combined samples first .. last - 1."""
    return np.asarray(loop.wide_out[pair][first:last])

