from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import align, control, lms, pa, signals
from model.build import LAT_CFR, LAT_EGRESS, LAT_INGRESS, LAT_LUT, LAT_MPOLY, LAT_PROT

LAT_TAP = LAT_INGRESS + LAT_CFR  # input to the reference tap
LAT_TAP_TO_OUT = LAT_LUT + LAT_MPOLY + LAT_PROT + LAT_EGRESS  # reference tap to tx_out
BLOCK = 32
TB_DELAY = 160  # tx_out to the observation input, at least BLOCK
LOOP_DELAY = LAT_TAP_TO_OUT + TB_DELAY + pa.FractionalDelay.CENTRE
LAT_PORT = LAT_TAP + LAT_TAP_TO_OUT  # s_axis_tx to tx_out


def as_int(handle):
    """Integer value of a signal, with unknown bits read as zero."""
    text = str(handle.value).upper()
    if "X" in text or "Z" in text or "U" in text:
        text = "".join(bit if bit in "01" else "0" for bit in text)
    return int(text, 2)


class Source:
    """Per-channel transmit samples, repeated cyclically, with valid and TDD patterns."""

    def __init__(self, channels, samples):
        self.channels = channels
        self.length = samples
        self.i = np.zeros((samples, channels), dtype=np.int64)
        self.q = np.zeros((samples, channels), dtype=np.int64)
        self.valid = np.ones((samples, channels), dtype=np.int64)
        self.tdd = np.ones((samples, channels), dtype=np.int64)
        self.x = np.zeros((samples, channels), dtype=complex)

    def set_channel(self, channel, x):
        i, q = signals.to_fixed(x[:self.length])
        self.i[:, channel] = i
        self.q[:, channel] = q
        self.x[:, channel] = signals.from_fixed(i, q)

    def words(self):
        data = []
        for row in range(self.length):
            word = 0
            for c in range(self.channels):
                word |= ((int(self.q[row, c]) & 0xFFFF) << 16 | (int(self.i[row, c]) & 0xFFFF)) << (32 * c)
            data.append(word)
        valid = [int(sum(int(v) << c for c, v in enumerate(row))) for row in self.valid]
        tdd = [int(sum(int(v) << c for c, v in enumerate(row))) for row in self.tdd]
        return data, valid, tdd


class Loop:
    """Closed loop tx_out -> PA -> RF switch -> ADC -> s_axis_obs, plus the transmit source.

    Everything is driven and sampled at the falling edge, so cycle k of the records is the cycle that
    ends with rising edge k of the clock after the loop started."""

    def __init__(self, bench, source, drive, fraction=0.0, gain=1.0, settle=96, taps=pa.MEMORY_TAPS,
                 adc_scale=0.7):
        self.bench = bench
        self.dut = bench.dut
        self.channels = bench.channels
        self.source = source
        self.words, self.valid_words, self.tdd_words = source.words()
        self.paths = [pa.ObservationPath(drive, fraction, adc_scale, taps, gain) for _ in range(self.channels)]
        self.switch = pa.Switch(settle)
        self.cycle = 0
        self.tx_raw = []
        self.obs_ready = [deque() for _ in range(self.channels)]
        self.obs_base = [0] * self.channels
        self.pa_out = [[] for _ in range(self.channels)]
        self.processed = 0
        self.obs_sent = []  # (valid, tdest, data) per cycle
        self.gaps = set()
        self.wrong_tags = {}
        self.tdd_override = {}
        self.input_offset = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def set_pa(self, channel, drive=None, taps=None):
        path = self.paths[channel]
        if drive is not None:
            path.pa.drive = drive
        if taps is not None:
            path.pa.taps = np.asarray(taps, dtype=complex)

    def input_index(self, cycle):
        """Source row presented in a loop cycle."""
        return (cycle - self.input_offset) % self.source.length

    def _process(self):
        rows = self.tx_raw[self.processed:]
        if not rows:
            return
        lanes = np.zeros((len(rows), self.channels), dtype=complex)
        for n, word in enumerate(rows):
            for c in range(self.channels):
                lane = word >> (32 * c) & 0xFFFFFFFF
                i = lane & 0xFFFF
                q = lane >> 16
                i -= (i >> 15) << 16
                q -= (q >> 15) << 16
                lanes[n, c] = (i + 1j * q) / 32768.0
        for c in range(self.channels):
            words, y = self.paths[c].stream(lanes[:, c])
            self.obs_ready[c].extend(int(w) for w in words)
            self.pa_out[c].extend(y)
        self.processed = len(self.tx_raw)

    def obs_word(self, channel, cycle):
        """ADC word that reaches the observation input in a loop cycle."""
        index = cycle - TB_DELAY - self.obs_base[channel]
        queue = self.obs_ready[channel]
        while index > 0 and len(queue) > 1:
            queue.popleft()
            self.obs_base[channel] += 1
            index -= 1
        if index < 0 or not queue:
            return 0
        return queue[0]

    async def _run(self):
        dut = self.dut
        length = self.source.length
        while True:
            await FallingEdge(dut.clk)
            k = self.cycle
            row = (k - self.input_offset) % length
            dut.s_axis_tx_tdata.value = self.words[row]
            dut.s_axis_tx_tvalid.value = self.valid_words[row]
            dut.tdd_tx_on.value = self.tdd_override.get(k, self.tdd_words[row])

            self.tx_raw.append(as_int(dut.tx_out_data))
            sel = as_int(dut.orx_sel)
            enabled = bool(as_int(dut.orx_en))
            if len(self.tx_raw) - self.processed >= BLOCK:
                self._process()

            settling = self.switch.step(sel, enabled)
            valid = int(enabled and k not in self.gaps)
            tdest = self.wrong_tags.get(k, sel)
            if not enabled:
                data = 0
            elif settling:
                data = self.switch.noise()
            else:
                data = self.obs_word(sel, k)
            dut.s_axis_obs_tvalid.value = valid
            dut.s_axis_obs_tdest.value = tdest
            dut.s_axis_obs_tdata.value = data
            self.obs_sent.append((valid, tdest, data))
            self.cycle += 1

    # RECORDS

    def pa_output(self, channel, first=0, last=None):
        return np.asarray(self.pa_out[channel][first:last])

    def reference_tap(self, channel, cycle):
        """{q, i} word on the reference tap of a channel in a loop cycle, with CFR disabled."""
        k = cycle - LAT_TAP
        if k < 0:
            return 0
        row = (k - self.input_offset) % self.source.length
        if not self.source.valid[row, channel]:
            return 0
        return (int(self.source.q[row, channel]) & 0xFFFF) << 16 | (int(self.source.i[row, channel]) & 0xFFFF)


def qam_loop(bench, samples=16384, rms=0.2, obo_db=2.0, seed=3, **options):
    """Loop with an independent 16-QAM signal on every channel and the PA driven at obo_db."""
    source = Source(bench.channels, samples)
    for c in range(bench.channels):
        source.set_channel(c, signals.qam16(samples, rms, seed=seed + 101 * c, periodic=True))
    drive = pa.obo_drive(source.x[:, 0], obo_db)
    return Loop(bench, source, drive, **options)


async def configure_channels(bench, loop_delay=LOOP_DELAY, settle=128):
    for c in range(bench.channels):
        await bench.write_reg("LOOP_DELAY", loop_delay, c)
        await bench.write_reg("SETTLE", settle, c)


# CAPTURE MEMORIES


def obs_memory_word(packed):
    """ADC word {q[13:0], i[13:0]} as the observation memory holds it, each part sign-extended to 16 bits."""
    i = packed & 0x3FFF
    q = packed >> 14 & 0x3FFF
    i |= 0xC000 if i & 0x2000 else 0
    q |= 0xC000 if q & 0x2000 else 0
    return q << 16 | i


async def read_capture(bench, loop, channel, length, since=0, loop_delay=LOOP_DELAY, checks=24, seed=0):
    """Both capture memories of the channel's last capture as a model.align.CaptureImage.

    The words are rebuilt from the loop records, placed by the first 16 reference words, and a spread of
    words of each memory is read back through the window to confirm them."""
    width = length + control.CAP_MARGIN
    head = [await bench.read(control.WIN_REF + 4 * a) for a in range(16)]
    start = next((c for c in range(loop.cycle - width, since - 1, -1)
                  if all(loop.reference_tap(channel, c + a) == head[a] for a in range(16))), None)
    assert start is not None, f"ch{channel}: reference memory matches no run of the reference tap"
    ref = [loop.reference_tap(channel, start + a) for a in range(width)]
    obs = []
    for a in range(width):
        valid, tdest, data = loop.obs_sent[start + a + loop_delay]
        assert valid and tdest == channel, f"ch{channel}: observation word {a} was not sent to this channel"
        obs.append(obs_memory_word(data))
    rng = np.random.default_rng(seed)
    for a in sorted(rng.choice(width, checks, replace=False).tolist()) + [width - 1]:
        seen = await bench.read(control.WIN_REF + 4 * a)
        assert seen == ref[a], f"ch{channel}: reference word {a} reads {seen:#010x}, loop record {ref[a]:#010x}"
        seen = await bench.read(control.WIN_OBS + 4 * a)
        assert seen == obs[a], f"ch{channel}: observation word {a} reads {seen:#010x}, loop record {obs[a]:#010x}"
    return align.CaptureImage.from_words(ref, obs, length), start


# TDD


def tdd_off(loop, channel, first, count):
    """Holds the channel's TDD flag low for count cycles from loop cycle first."""
    for k in range(first, first + count):
        word = loop.tdd_override.get(k, loop.tdd_words[loop.input_index(k)])
        loop.tdd_override[k] = word & ~(1 << channel)


def output_lane(loop, channel, first, last):
    """tx_out of one channel over loop cycles first .. last - 1, as {q, i} words."""
    return [word >> (32 * channel) & 0xFFFFFFFF for word in loop.tx_raw[first:last]]


# ONE CHANNEL UNDER FIRMWARE CONTROL


class AdaptingChannel:
    """Commands of one loop channel with the control model alongside.

    The EP that decides a rollback is read from the channel, after it has been checked against the EP that
    the model computes from the capture, because the solver's reciprocal is not specified bit for bit.
    Table and EP mismatches are collected in errors so that a run reports all of them."""

    EP_TOLERANCE = 1e-5  # relative, the solver's reciprocal and Newton steps against an exact quotient

    def __init__(self, bench, loop, model, channel, corr_len=None, min_peak=None, ep_peak=None):
        self.bench = bench
        self.loop = loop
        self.model = model
        self.ch = channel
        self.corr_len = control.GLOBAL["ALIGN_CORR_LEN"].reset if corr_len is None else corr_len
        self.min_peak = control.GLOBAL["ALIGN_MIN_PEAK"].reset if min_peak is None else min_peak
        self.ep_peak = control.GLOBAL["EP_PEAK"].reset if ep_peak is None else ep_peak
        self.aligned = None
        self.capture_start = None
        self.errors = []
        self.lms_cycles = []
        self.last_tdd_gap = None
        self.capture_pushed = 0
        self.log = bench.log

    def _expect(self, cmd, record, expected):
        assert record.status == expected, (f"ch{self.ch} {control.Op(cmd.op).name}: seen "
                                           f"{control.Status(record.status).name}, model {control.Status(expected).name}")

    def _aligns(self, cmd, outcome):
        """Window of the alignment that the command runs on a fresh capture of this channel, or None."""
        model = self.model
        c = model.chan[self.ch]
        if outcome.fault or outcome.align != "ok" or cmd.channel != self.ch or c.state == control.State.FAULT:
            return None
        if cmd.op == control.Op.ALIGN:
            if control.fields_ok(cmd) and model.buffer.valid and model.buffer.channel == self.ch:
                return cmd.arg & 0x7F
            return None
        if cmd.op == control.Op.VERIFY and outcome.capture == "ok":
            verifiable = c.state in (control.State.POLY, control.State.TABLE, control.State.TRACKING)
            if verifiable and c.last_capture is not None and c.last_win is not None:
                return c.last_win
        return None

    async def step(self, cmd, outcome=None, timeout_cycles=400000, next_index=None):
        """One command; ALIGN and VERIFY take their alignment outcome from the model's alignment of the
        capture, and SOLVE, VERIFY and LMS their EP from the channel once it has been checked."""
        if cmd.op in (control.Op.CAPTURE, control.Op.VERIFY):
            self.capture_pushed = self.loop.cycle
        record = await self.bench.run(cmd, timeout_cycles)
        outcome = outcome or control.Outcome()
        win = self._aligns(cmd, outcome)
        if win is not None:
            length = self.model.chan[self.ch].last_capture[0]
            result = await self.observe(length, win)
            if result.status != align.ALIGN_OK:
                outcome.align = "range"
        if cmd.op in (control.Op.SOLVE, control.Op.VERIFY, control.Op.LMS):
            outcome.ep = await self.bench.ep(self.ch)
        if cmd.op == control.Op.LMS and outcome.aligned is None:
            outcome.aligned = self.aligned
        expected = self.model.execute(cmd, outcome, next_index)
        self._expect(cmd, record, expected)
        if self._measured(cmd, outcome, expected):
            self.check_ep(control.Op(cmd.op).name, outcome.ep)
        return record

    def _measured(self, cmd, outcome, status):
        """True when the command measured the EP of the aligned capture the channel last observed."""
        if self.aligned is None or cmd.op not in (control.Op.SOLVE, control.Op.VERIFY, control.Op.LMS):
            return False
        if cmd.op == control.Op.VERIFY and outcome.align != "ok":
            return False
        return status in (control.Status.OK, control.Status.ROLLED_BACK, control.Status.SINGULAR)

    # Capture buffer

    async def observe(self, length=None, win=None):
        """Reads the channel's capture and aligns it with the model, for the EP check and the next LMS."""
        c = self.model.chan[self.ch]
        length = c.last_capture[0] if length is None else length
        win = c.last_win if win is None else win
        image, start = await read_capture(self.bench, self.loop, self.ch, length, self.capture_pushed)
        result = align.align(image, win, self.corr_len, self.min_peak)
        self.capture_start = start
        if result.status != align.ALIGN_OK:
            self.aligned = None
            self.log.info(f"ch{self.ch} capture at loop cycle {start}: the model finds ALIGN_RANGE")
            return result
        self.aligned = align.stream(image, result)
        self.log.info(f"ch{self.ch} capture at loop cycle {start}: lag {result.lag}, fraction {result.coarse} "
                      f"then {result.mu}, gain {result.gain}, EP {self.model_ep():.3e}")
        return result

    def model_ep(self):
        return align.error_power(*self.aligned, peak=self.ep_peak)

    def fail(self, message):
        self.log.error(message)
        self.errors.append(message)

    def check_ep(self, label, ep):
        expected = self.model_ep()
        if abs(ep - expected) > self.EP_TOLERANCE * expected:
            self.fail(f"{label}: EP {ep:.6e}, model {expected:.6e}")

    # Rounds

    async def poly_round(self, length, win=64, at=control.At.NOW):
        await self.step(control.capture(self.ch, length, trig_tdd=True))
        await self.step(control.align(self.ch, win))
        await self.step(control.solve(self.ch))
        await self.commit(at)
        return await self.verify()

    async def verify(self):
        return await self.step(control.verify(self.ch))

    async def lms(self, mu_exp, sweeps, label="LMS"):
        """LMS on the capture in the buffer: status, EP, cycles and the staged table against the model."""
        cmd = control.lms(self.ch, mu_exp, sweeps)
        start = self.bench.cycle
        await self.bench.push(cmd)
        while (await self.bench.queue_status())[1] < 1:
            await self.bench.cycles(16)
        cycles = self.bench.cycle - start
        record = await self.bench.pop()
        assert record is not None and record.tag == cmd.tag, f"ch{self.ch} LMS record {record}"
        ep = await self.bench.ep(self.ch)
        outcome = control.Outcome(ep=ep, aligned=self.aligned)
        expected = self.model.execute(cmd, outcome)
        self._expect(cmd, record, expected)
        self.log.info(f"{label}: mu 2^-{mu_exp}, {sweeps} sweeps, {control.Status(expected).name} "
                      f"{cycles} cycles after the push, EP {ep:.3e}")
        if self._measured(cmd, outcome, expected):
            self.check_ep(label, ep)
        if expected == control.Status.OK:
            self.lms_cycles.append(cycles)
            await self.check_tables(label, mu_exp, sweeps)
        return record, cycles

    async def commit(self, at=control.At.NOW, sample=0, next_index=None, tdd_gap=64, cmd=None):
        """COMMIT, or the given COMMIT command; with next_tdd a TDD-off period is placed once the commit is armed."""
        c = self.model.chan[self.ch]
        if cmd is None:
            cmd = control.commit(self.ch, at, sample)
        at = cmd.arg & 3
        if at != control.At.NEXT_TDD or not (c.poly_staged or c.lut_staged):
            return await self.step(cmd, next_index=next_index)
        await self.bench.push(cmd)
        for _ in range(100):
            if (await self.bench.channel_status(self.ch))["armed"]:
                break
            await self.bench.cycles(16)
        else:
            raise AssertionError(f"ch{self.ch}: COMMIT next_tdd never armed")
        gap = self.loop.cycle + 32
        tdd_off(self.loop, self.ch, gap, tdd_gap)
        self.last_tdd_gap = (gap, gap + tdd_gap)
        record = (await self.bench.collect(1, 20000, poll=16))[0]
        assert record.tag == cmd.tag, f"ch{self.ch} COMMIT record {record}"
        self._expect(cmd, record, self.model.execute(cmd))
        return record

    async def table_words(self, offset):
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch + offset
        words = [await self.bench.read(base + 4 * w) for w in range(2 * self.model.nodes)]
        return list(zip(words[0::2], words[1::2]))

    async def check_tables(self, label, mu_exp, sweeps):
        seen = {}
        for name, offset, active in (("active", control.COEF_LUT_ACTIVE, True),
                                     ("shadow", control.COEF_LUT_SHADOW, False)):
            expected = self.model.table_copy(self.ch, active)
            seen[name] = await self.table_words(offset)
            if expected == control.UNKNOWN:
                continue
            wrong = [k for k in range(len(seen[name])) if seen[name][k] != tuple(expected[k])]
            if wrong:
                k = wrong[0]
                self.fail(f"{label}: {len(wrong)} of {len(seen[name])} nodes of the {name} table copy differ, "
                          f"first node {k}: {seen[name][k][0]:#010x} {seen[name][k][1]:#010x}, "
                          f"model {expected[k][0]:#010x} {expected[k][1]:#010x}")

        # Once the tables have parted, the step alone is judged from the block's own active table
        if seen["active"] != [tuple(w) for w in self.model.table_copy(self.ch)]:
            samples = lms.lms_samples(*self.aligned, self.model.nodes)
            alone = lms.adapt(samples, seen["active"], mu_exp, sweeps).table
            verdict = "equals" if [tuple(w) for w in alone] == seen["shadow"] else "differs from"
            self.log.info(f"{label}: from the block's active table the model's LMS {verdict} the block's shadow")

    async def check_status(self):
        await self.step(control.status(self.ch))
        seen = await self.bench.read_reg("SNAP_STATUS", self.ch)
        expected = self.model.chan[self.ch].snap_status
        assert seen == expected, (f"ch{self.ch} SNAP_STATUS {control.decode_status(seen)}, "
                                  f"model {control.decode_status(expected)}")
        snap_ep = control.bits_f32(await self.bench.read_reg("SNAP_EP", self.ch))
        assert snap_ep == self.model.chan[self.ch].snap_ep, (f"ch{self.ch} SNAP_EP {snap_ep:.6e}, "
                                                            f"model {self.model.chan[self.ch].snap_ep:.6e}")
        return control.decode_status(seen)

    async def poly_coefs(self):
        count = self.bench.order * self.bench.depth
        base = control.WIN_COEF + control.WIN_COEF_STRIDE * self.ch + control.COEF_POLY_ACTIVE
        words = [await self.bench.read(base + 4 * w) for w in range(2 * count)]
        values = [control.bits_f32(w) for w in words]
        return np.array(values[0::2]) + 1j * np.array(values[1::2])


# HELPERS OF THE TABLE TESTS


async def start_loop(bench, settle_cycles=9000):
    await bench.start()
    loop = qam_loop(bench)
    loop.start()
    await configure_channels(bench)
    await wait_loop(bench, loop, settle_cycles)
    return loop


async def wait_loop(bench, loop, cycle):
    while loop.cycle < cycle:
        await bench.cycles(1 if cycle - loop.cycle < 64 else 64)


def input_word(loop, channel, cycle):
    """{q, i} that an identity channel puts on tx_out for the sample presented in a loop cycle."""
    row = loop.input_index(cycle)
    tdd = loop.tdd_override.get(cycle, loop.tdd_words[row]) >> channel & 1
    if not loop.source.valid[row, channel] or not tdd:
        return 0
    return loop.words[row] >> (32 * channel) & 0xFFFFFFFF


def outputs_by_row(loop, channel, first, last):
    """tx_out words of one channel over loop cycles first .. last - 1, keyed by the source row they came from."""
    words = output_lane(loop, channel, first, last)
    return {loop.input_index(k - LAT_PORT): w for k, w in zip(range(first, last), words)}
