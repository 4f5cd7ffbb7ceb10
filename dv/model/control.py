import struct
from dataclasses import dataclass, field
from enum import IntEnum

import softfloatpy as sf

from . import pairing
from .build import EP_PEAK_RESET, STAGE_LUT, STAGE_POLY, XTERM_LAG_MAX, XTERM_LEAD, simulated_build
from .lms import adapt, identity_words, lms_samples

# ENCODINGS


class Op(IntEnum):
    NOP = 0
    CAPTURE = 1
    ALIGN = 2
    SOLVE = 3
    LMS = 4
    COMMIT = 5
    VERIFY = 6
    STATUS = 7
    CLEAR = 8


class Status(IntEnum):
    OK = 0
    ROLLED_BACK = 1
    BAD_COMMAND = 2
    BAD_CHANNEL = 3
    STATE = 4
    NOT_CONVERGED = 5
    NO_CAPTURE = 6
    STALE_CAPTURE = 7
    NOT_ALIGNED = 8
    ALIGN_RANGE = 9
    CAPTURE_ABORT = 10
    SINGULAR = 11
    NOTHING_STAGED = 12
    LATE = 13
    TIMEOUT = 14
    FAULT = 15


class State(IntEnum):
    IDLE = 0
    POLY = 1
    TABLE = 2
    TRACKING = 3
    FAULT = 4


class At(IntEnum):
    NOW = 0
    SAMPLE = 1
    NEXT_TDD = 2


CAP_DEPTH = 4096
CAP_MARGIN_BASE = 136
CAP_LEN_MIN = 64


def cap_margin(cross_terms):
    """Capture words beyond len: 65 lags each side, the Farrow taps and memory depth, and with cross
    terms the lead and the largest lag."""
    return CAP_MARGIN_BASE + (XTERM_LEAD + XTERM_LAG_MAX if cross_terms else 0)


def cap_len_max(cross_terms):
    return CAP_DEPTH - cap_margin(cross_terms)


# Capture limits of the build under test
CAP_MARGIN = cap_margin(simulated_build().cross_terms)
CAP_LEN_MAX = cap_len_max(simulated_build().cross_terms)
ALIGN_WIN_MAX = 64
QUEUE_DEPTH = 16
COMPL_DEPTH = 16
COMMIT_AHEAD_MAX = 1 << 24
LMS_MU_MIN = 4
LMS_MU_MAX = 31


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_f32(word):
    return struct.unpack("<f", struct.pack("<I", word & 0xFFFFFFFF))[0]


# COMMAND WORDS


@dataclass
class Command:
    op: int
    channel: int
    tag: int = 0
    arg: int = 0
    param: int = 0

    def words(self):
        word0 = (self.op & 0xF) | (self.channel & 0xF) << 4 | (self.tag & 0xFF) << 8
        word0 |= (self.arg & 0xFFFF) << 16
        return word0, self.param & 0xFFFFFFFF

    @classmethod
    def from_words(cls, word0, word1):
        return cls(word0 & 0xF, word0 >> 4 & 0xF, word0 >> 8 & 0xFF, word0 >> 16, word1)


def capture(channel, length, trig_tdd=False, tag=0):
    return Command(Op.CAPTURE, channel, tag, length & 0x1FFF, int(trig_tdd))


def align(channel, win, tag=0):
    return Command(Op.ALIGN, channel, tag, win & 0x7F)


def solve(channel, lambda_exp=20, two_pass=False, stage=0, tag=0):
    return Command(Op.SOLVE, channel, tag, stage & 3 | int(two_pass) << 4 | (lambda_exp & 0x3F) << 8)


def lms(channel, mu_exp=9, sweeps=4, stage=1, tag=0):
    return Command(Op.LMS, channel, tag, stage & 3 | (mu_exp & 0x3F) << 8, sweeps & 0xFF)


def commit(channel, at=At.NOW, sample=0, tag=0):
    return Command(Op.COMMIT, channel, tag, int(at) & 3, sample)


def verify(channel, tag=0):
    return Command(Op.VERIFY, channel, tag)


def status(channel, tag=0):
    return Command(Op.STATUS, channel, tag)


def clear(channel, tag=0):
    return Command(Op.CLEAR, channel, tag)


def fields_ok(cmd, cross_terms=None):
    """Range check of the opcode and the fields that the opcode uses."""
    a, b = cmd.arg, cmd.param
    if cmd.op == Op.CAPTURE:
        longest = CAP_LEN_MAX if cross_terms is None else cap_len_max(cross_terms)
        return CAP_LEN_MIN <= (a & 0x1FFF) <= longest
    if cmd.op == Op.ALIGN:
        return 1 <= (a & 0x7F) <= ALIGN_WIN_MAX
    if cmd.op == Op.SOLVE:
        return (a & 3) == 0 and 1 <= (a >> 8 & 0x3F) <= 63
    if cmd.op == Op.LMS:
        return (a & 3) == 1 and LMS_MU_MIN <= (a >> 8 & 0x3F) <= LMS_MU_MAX and 1 <= (b & 0xFF) <= 255
    if cmd.op == Op.COMMIT:
        return (a & 3) in (At.NOW, At.SAMPLE, At.NEXT_TDD)
    return cmd.op in (Op.VERIFY, Op.STATUS, Op.CLEAR)


# COMPLETION RECORDS


@dataclass(frozen=True)
class Record:
    status: int
    op: int
    channel: int
    tag: int

    def word(self):
        return 1 << 31 | (self.tag & 0xFF) << 16 | (self.channel & 7) << 8 | (self.op & 0xF) << 4 | self.status & 0xF

    @classmethod
    def from_word(cls, word):
        if not word >> 31 & 1:
            return None
        return cls(word & 0xF, word >> 4 & 0xF, word >> 8 & 7, word >> 16 & 0xFF)

    def __str__(self):
        try:
            op = Op(self.op).name
        except ValueError:
            op = f"op{self.op}"
        return f"{op} ch{self.channel} tag{self.tag:#04x} -> {Status(self.status).name}"


# REGISTER MAP

ID_VALUE = 0x48445031
VERSION_VALUE = 0x00010001


@dataclass(frozen=True)
class Reg:
    name: str
    offset: int
    access: str
    reset: int
    mask: int = 0xFFFFFFFF


GLOBAL_REGS = [
    Reg("ID", 0x000, "RO", ID_VALUE),
    Reg("BUILD", 0x004, "RO", 0),
    Reg("VERSION", 0x008, "RO", VERSION_VALUE),
    Reg("CMD_WORD0", 0x010, "RW", 0),
    Reg("CMD_WORD1", 0x014, "WO", 0),
    Reg("QUEUE_STATUS", 0x018, "RO", 0, 0x11F1F),
    Reg("COMPLETION", 0x01C, "RO", 0),
    Reg("IRQ_STATUS", 0x020, "W1C", 0, 0xF),
    Reg("IRQ_ENABLE", 0x024, "RW", 0, 0xF),
    Reg("CONV_THRESHOLD", 0x030, "RW", 0x3A800000),
    Reg("SINGULAR_THRESHOLD", 0x034, "RW", 0x37800000),
    Reg("VERIFY_MARGIN", 0x038, "RW", 0x3F600000),
    Reg("WAIT_TIMEOUT", 0x03C, "RW", 0x00100000),
    Reg("LEASE_TIMEOUT", 0x040, "RW", 0x00010000),
    Reg("ALIGN_CORR_LEN", 0x044, "RW", 256, 0x1FFF),
    Reg("ALIGN_MIN_PEAK", 0x048, "RW", 0x3F000000),
    Reg("VERIFY_FLOOR", 0x04C, "RW", 0x33D6BF95),
    Reg("EP_PEAK", 0x050, "RW", EP_PEAK_RESET, 0xFFFF),
]

CHANNEL_REGS = [
    Reg("STATUS", 0x00, "RO", 0, 0x00FF0707 | 0xFF00),
    Reg("EP", 0x04, "RO", 0),
    Reg("SNAP_STATUS", 0x08, "RO", 0),
    Reg("SNAP_EP", 0x0C, "RO", 0),
    Reg("LOOP_DELAY", 0x10, "RW", 0, 0xFFFF),
    Reg("SETTLE", 0x14, "RW", 256, 0xFFFF),
    Reg("CFR_THRESHOLD", 0x18, "RW", 0x80008000),
    Reg("CFR_WINDOW", 0x1C, "RW", 0x00000404, 0x0F0F),
    Reg("PULSE_ADDR", 0x20, "RW", 0, 0x13F),
    Reg("PULSE_DATA", 0x24, "WO", 0),
    Reg("PLIM_THRESHOLD", 0x28, "RW", 0xFFFFFFFF),
    Reg("PLIM_CONFIG", 0x2C, "RW", 0, 0xF10F),
    Reg("METER_IN", 0x30, "RO", 0),
    Reg("METER_OUT", 0x34, "RO", 0),
    Reg("SAT_COUNT", 0x38, "RO", 0),
    Reg("CFR_SKIPPED", 0x3C, "RO", 0),
]

GLOBAL = {r.name: r for r in GLOBAL_REGS}
CHANNEL = {r.name: r for r in CHANNEL_REGS}
CHAN_BASE = 0x100
CHAN_STRIDE = 0x40
REG_PAIRING_BASE = 0x080
CHANNELS_MAX = 8
WIN_REF = 0x10000
WIN_OBS = 0x14000
WIN_COEF = 0x18000
WIN_COEF_STRIDE = 0x1000
COEF_POLY_ACTIVE = 0x000
COEF_POLY_SHADOW = 0x100
COEF_LUT_ACTIVE = 0x200
COEF_LUT_SHADOW = 0x400
COEF_CROSS_ACTIVE = 0x600
COEF_CROSS_SHADOW = 0x700
COEF_PAIRING_ACTIVE = 0x800
COEF_PAIRING_SHADOW = 0x804

IRQ_COMPLETION = 0
IRQ_OVERFLOW = 1
IRQ_FAULT = 2
IRQ_COMPL_FULL = 3


def chan_addr(channel, name):
    return CHAN_BASE + CHAN_STRIDE * channel + CHANNEL[name].offset


REG_WIDE_MODE = 0x054


def wide_built(channels, wide_mode=None):
    if wide_mode is None:
        wide_mode = simulated_build().wide_mode
    return int(wide_mode != 0 and channels > 1)


def build_word(channels=4, order=5, depth=3, nodes=32, cross_terms=None, wide_mode=None):
    if cross_terms is None:
        cross_terms = simulated_build().cross_terms
    word = channels & 0xF | (order & 0xF) << 4 | (depth & 0xF) << 8 | (nodes & 0x7F) << 12
    return word | (cross_terms & 0x7) << 20 | wide_built(channels, wide_mode) << 24


def pairing_addr(channel):
    return REG_PAIRING_BASE + 4 * channel


def mapped_addresses(channels, cross_terms=None):
    """Every word address that decodes to a register, global or channel."""
    if cross_terms is None:
        cross_terms = simulated_build().cross_terms
    addrs = {r.offset for r in GLOBAL_REGS}
    # WIDE_MODE is left out of the generic register tests, because its writes change the mode
    if wide_built(channels):
        addrs.add(REG_WIDE_MODE)
    for ch in range(channels):
        addrs |= {chan_addr(ch, r.name) for r in CHANNEL_REGS}
        if cross_terms:
            addrs.add(pairing_addr(ch))
    return addrs


def unmapped_addresses(channels, cross_terms=None):
    """Word addresses of the register page that must read zero."""
    mapped = mapped_addresses(channels, cross_terms)
    return [a for a in range(0, CHAN_BASE + CHAN_STRIDE * CHANNELS_MAX + 0x100, 4) if a not in mapped]


class RegisterFile:
    """Expected contents of the plain registers, as firmware sees them."""

    def __init__(self, channels=4, order=5, depth=3, nodes=32, cross_terms=None):
        if cross_terms is None:
            cross_terms = simulated_build().cross_terms
        self.channels = channels
        self.cross_terms = cross_terms
        self.build = build_word(channels, order, depth, nodes, cross_terms)
        self.reset()

    def reset(self):
        self.values = {}
        for r in GLOBAL_REGS:
            self.values[r.offset] = r.reset
        self.values[GLOBAL["BUILD"].offset] = self.build
        for ch in range(self.channels):
            for r in CHANNEL_REGS:
                self.values[chan_addr(ch, r.name)] = r.reset
            if self.cross_terms:
                self.values[pairing_addr(ch)] = 0

    def access_of(self, addr):
        for r in GLOBAL_REGS:
            if r.offset == addr:
                return r
        if self.cross_terms and REG_PAIRING_BASE <= addr < REG_PAIRING_BASE + 4 * self.channels and addr % 4 == 0:
            return Reg("PAIRING", addr, "RW", 0, pairing.register_value(0xFFFFFFFF, self.cross_terms))
        if CHAN_BASE <= addr < CHAN_BASE + CHAN_STRIDE * self.channels:
            offset = (addr - CHAN_BASE) % CHAN_STRIDE
            return next(r for r in CHANNEL_REGS if r.offset == offset)
        return None

    def write(self, addr, data, solve_pending=False):
        """Returns True when the write completes with PSLVERR."""
        reg = self.access_of(addr)
        if reg is None or reg.access != "RW":
            return False
        if reg.name == "PAIRING" and solve_pending:
            return True
        if reg.name == "PULSE_ADDR":
            data &= 0x13F
        self.values[addr] = data & reg.mask
        return False

    def pulse_write(self, channel):
        addr = chan_addr(channel, "PULSE_ADDR")
        value = self.values[addr]
        tap = value & 0x3F
        tap = 0 if tap >= 62 else tap + 1
        self.values[addr] = value & ~0x3F | tap

    def read(self, addr):
        reg = self.access_of(addr)
        if reg is None or reg.access == "WO":
            return 0
        return self.values[addr]


# CHANNEL STATUS WORD


def status_word(state, round_count=0, converged=False, fault=False, poly_staged=False, lut_staged=False,
                armed=False, lease=False, valid_capture=False, aligned=False):
    word = int(state) & 7 | (round_count & 0xFF) << 8
    for bit, flag in ((16, converged), (17, fault), (18, poly_staged), (19, lut_staged), (20, armed),
                      (21, lease), (22, valid_capture), (23, aligned)):
        word |= int(bool(flag)) << bit
    return word


def decode_status(word):
    return dict(state=word & 7, round=word >> 8 & 0xFF, converged=word >> 16 & 1, fault=word >> 17 & 1,
                poly_staged=word >> 18 & 1, lut_staged=word >> 19 & 1, armed=word >> 20 & 1,
                lease=word >> 21 & 1, valid_capture=word >> 22 & 1, aligned=word >> 23 & 1)


# SEQUENCER MODEL

UNKNOWN = "unknown"  # a table whose contents the model was not given the samples for


@dataclass(frozen=True)
class AbortedWrite:
    """An identity bank whose job a trip aborted in its writes. It stays identity unless every node was
    written before the abort, so it reads as identity or as the whole result."""

    table: object = UNKNOWN  # what the job would have written


@dataclass
class Outcome:
    """What the engines and the environment do with one command.

    The testbench knows these from its own stimulus (a trigger never given, a gap injected, a
    deliberately worse bank) and from the floating-point model of the loop (ep)."""

    capture: str = "ok"  # ok, abort, timeout
    align: str = "ok"  # ok, range
    ep: float = 0.0  # EP of the capture the command measures
    singular: bool = False  # SOLVE, or LMS without aligned samples
    commit: str = "ok"  # ok, timeout
    fault: bool = False  # power limit trips while the command runs
    aligned: tuple = None  # x_al I, Q and y~ I, Q of the capture an LMS adapts from


@dataclass
class ChannelState:
    channel: int = 0
    state: State = State.IDLE
    round: int = 0
    converged: bool = False
    fault: bool = False
    poly_staged: bool = False
    lut_staged: bool = False
    staged_baseline: float = 0.0
    poly_version: int = 0
    lut_version: int = 0
    shadow_previous: bool = False
    unverified: bool = False
    unverified_stage: int = STAGE_POLY
    unverified_baseline: float = 0.0
    unverified_prev_state: State = State.IDLE
    kept_eps: dict = field(default_factory=dict)
    kept_table_eps: dict = field(default_factory=dict)
    lut_banks: list = field(default_factory=lambda: [None, None])  # None while the identity flag is set
    lut_select: int = 0
    pairing: int = 0  # PAIRING register
    poly_select: int = 0
    poly_pairing: list = field(default_factory=lambda: [0, 0])  # pairing of each polynomial bank
    last_lms: object = None
    ep: float = 0.0
    snap_status: int = 0
    snap_ep: float = 0.0
    last_capture: tuple = None
    last_win: int = None

    def status_word(self, buffer):
        lease = buffer.owner == self.channel
        valid = buffer.valid and buffer.channel == self.channel
        return status_word(self.state, self.round, self.converged, self.fault, self.poly_staged, self.lut_staged,
                           False, lease, valid, valid and buffer.aligned)


@dataclass
class Buffer:
    owner: int = None
    channel: int = None
    valid: bool = False
    aligned: bool = False
    versions: tuple = None


def f32(value):
    return sf.Float32.from_float(float(value))


class ControlModel:
    """Transaction-level model of dispatch checks, channel states, EP rules, the lease and the gain table.

    Commands are executed one at a time in the order of the channel's completions; the caller
    interleaves channels as it likes because the rules of one channel only meet those of another
    through the capture buffer."""

    def __init__(self, channels=4, verify_margin=None, conv_threshold=None, nodes=32, verify_floor=None,
                 depth=None, cross_terms=None):
        reset = {name: bits_f32(GLOBAL[name].reset) for name in ("VERIFY_MARGIN", "VERIFY_FLOOR", "CONV_THRESHOLD")}
        verify_margin = reset["VERIFY_MARGIN"] if verify_margin is None else verify_margin
        verify_floor = reset["VERIFY_FLOOR"] if verify_floor is None else verify_floor
        conv_threshold = reset["CONV_THRESHOLD"] if conv_threshold is None else conv_threshold
        build = simulated_build()
        self.channels = channels
        self.nodes = nodes
        self.depth = build.memory_depth if depth is None else depth
        self.cross_terms = build.cross_terms if cross_terms is None else cross_terms
        self.verify_margin = verify_margin
        self.verify_floor = verify_floor
        self.conv_threshold = conv_threshold
        self.reset()

    def reset(self):
        self.chan = [ChannelState(ch) for ch in range(self.channels)]
        self.buffer = Buffer()

    # Lease and buffer

    def _end_lease(self, ch):
        if self.buffer.owner == ch:
            self.buffer.owner = None

    def _take_buffer(self, ch):
        if self.buffer.owner != ch:
            self.buffer.owner = ch
        self.buffer.valid = False
        self.buffer.aligned = False
        self.buffer.channel = ch

    def _has_capture(self, ch):
        b = self.buffer
        return b.valid and b.channel == ch

    # Gain-table copies

    def table_copy(self, ch, active=True):
        """Binary32 (re, im) words of a table copy as the window reads them, or UNKNOWN."""
        c = self.chan[ch]
        bank = c.lut_banks[c.lut_select if active else 1 - c.lut_select]
        if bank is None:
            return identity_words(self.nodes)
        if isinstance(bank, AbortedWrite):
            return UNKNOWN
        return bank

    def table_choices(self, ch, active=True):
        """Every table copy the window may read, or UNKNOWN."""
        c = self.chan[ch]
        bank = c.lut_banks[c.lut_select if active else 1 - c.lut_select]
        if isinstance(bank, AbortedWrite):
            if bank.table == UNKNOWN:
                return UNKNOWN
            return [identity_words(self.nodes), bank.table]
        copy = self.table_copy(ch, active)
        return UNKNOWN if copy == UNKNOWN else [copy]

    # Pairing

    def write_pairing(self, ch, word, solve_pending=False):
        """PAIRING write of a built channel; returns True when it completes with PSLVERR."""
        if not self.cross_terms:
            return False
        if solve_pending:
            return True
        self.chan[ch].pairing = pairing.register_value(word, self.cross_terms)
        return False

    def read_pairing(self, ch):
        return self.chan[ch].pairing if self.cross_terms and ch < self.channels else 0

    def bank_pairing(self, ch, active=True):
        """Pairing of the active or shadow polynomial bank, as the coefficient window reads it."""
        c = self.chan[ch]
        return c.poly_pairing[c.poly_select if active else 1 - c.poly_select]

    def pairing_legal(self, ch):
        return pairing.legal(self.chan[ch].pairing, self.cross_terms, self.depth)

    # EP, verification and convergence

    def rise_limit(self, baseline):
        """fma(baseline, VERIFY_MARGIN, baseline) + VERIFY_FLOOR in binary32."""
        limit = sf.f32_mul_add(f32(baseline), f32(self.verify_margin), f32(baseline))
        return sf.f32_add(limit, f32(self.verify_floor)).to_float()

    def _measure(self, c, ep, test=True):
        """First EP of a capture: verification of an unverified commit, then convergence.

        A fit that ends with SINGULAR records the EP of the kept version without the convergence test."""
        c.ep = ep
        if c.unverified:
            if ep > self.rise_limit(c.unverified_baseline):
                self._rollback(c)
                return True
            c.unverified = False
        version = c.poly_version
        if c.state != State.IDLE and version not in c.kept_eps:
            c.kept_eps[version] = ep
            if test and version - 1 in c.kept_eps and version - 1 > 0:
                c.converged = abs(ep - c.kept_eps[version - 1]) < self.conv_threshold
        version = c.lut_version
        if version > 0 and version not in c.kept_table_eps:
            c.kept_table_eps[version] = ep
            if test and version - 1 in c.kept_table_eps:
                close = abs(ep - c.kept_table_eps[version - 1]) < self.conv_threshold
                if c.state == State.TABLE and close:
                    c.state = State.TRACKING
                elif c.state == State.TRACKING and not close:
                    c.state = State.TABLE
        return False

    def _rollback(self, c):
        c.unverified = False
        c.shadow_previous = False
        if c.unverified_stage == STAGE_LUT:
            c.kept_table_eps.pop(c.lut_version, None)
            c.lut_version -= 1
            c.lut_select ^= 1
        else:
            c.kept_eps.pop(c.poly_version, None)
            c.poly_version -= 1
            c.round -= 1
            c.poly_select ^= 1
        c.state = c.unverified_prev_state
        self._end_lease(c.channel)

    # Dispatch

    def execute(self, cmd, outcome=None, next_index=None):
        """Status of one command at dispatch; next_index is the channel's next sample index."""
        o = outcome or Outcome()
        if cmd.channel >= self.channels:
            return Status.BAD_CHANNEL
        c = self.chan[cmd.channel]
        if cmd.op == Op.SOLVE:
            c.poly_staged = False
        if cmd.op == Op.LMS:
            c.lut_staged = False
        if not fields_ok(cmd, self.cross_terms):
            return Status.BAD_COMMAND
        if cmd.op == Op.SOLVE and not self.pairing_legal(cmd.channel):
            return Status.BAD_COMMAND
        if c.state == State.FAULT and cmd.op not in (Op.STATUS, Op.CLEAR):
            return Status.FAULT
        if o.fault and cmd.op in (Op.SOLVE, Op.LMS):
            self._fault_in_job(c, cmd, o)
            self.trip(cmd.channel)
            return Status.FAULT
        if cmd.op == Op.COMMIT:
            result = self._do_commit(c, cmd, o, next_index)
        else:
            result = getattr(self, "_do_" + Op(cmd.op).name.lower())(c, cmd, o)
        if o.fault and cmd.op not in (Op.STATUS, Op.CLEAR):
            self.trip(cmd.channel)
            if cmd.op == Op.COMMIT and result == Status.OK:
                return result
            return Status.FAULT
        return result

    def _fault_in_job(self, c, cmd, o):
        """A trip during SOLVE or LMS drops the job's result. An abort may leave the shadow partly written,
        and a partly written identity bank stays identity."""
        if cmd.op != Op.LMS:
            return
        shadow = 1 - c.lut_select
        start = self.table_copy(c.channel)
        result = None
        if fields_ok(cmd) and o.aligned is not None and start != UNKNOWN:
            result = adapt(lms_samples(*o.aligned, self.nodes), start, cmd.arg >> 8 & 0x3F, cmd.param & 0xFF)
            if result.singular:
                return
        if c.lut_banks[shadow] is None:
            c.lut_banks[shadow] = AbortedWrite(UNKNOWN if result is None else result.table)
        else:
            c.lut_banks[shadow] = UNKNOWN

    def trip(self, ch):
        c = self.chan[ch]
        c.state = State.FAULT
        c.fault = True
        self._end_lease(ch)

    def _capture(self, c, o):
        self._take_buffer(c.channel)
        if o.capture != "ok":
            self._end_lease(c.channel)
            return Status.CAPTURE_ABORT if o.capture == "abort" else Status.TIMEOUT
        self.buffer.valid = True
        self.buffer.versions = (c.poly_version, c.lut_version)
        return Status.OK

    def _align(self, c, o):
        if o.align != "ok":
            self.buffer.aligned = False
            return Status.ALIGN_RANGE
        self.buffer.aligned = True
        return Status.OK

    def _do_capture(self, c, cmd, o):
        c.last_capture = (cmd.arg & 0x1FFF, cmd.param & 1)
        return self._capture(c, o)

    def _do_align(self, c, cmd, o):
        if not self._has_capture(c.channel):
            return Status.NO_CAPTURE
        c.last_win = cmd.arg & 0x7F
        return self._align(c, o)

    def capture_usable(self, ch):
        """True when a SOLVE or LMS of the channel would find an aligned capture of its active versions."""
        return self._fit_checks(self.chan[ch]) is None

    def _fit_checks(self, c):
        if not self._has_capture(c.channel):
            return Status.NO_CAPTURE
        if not self.buffer.aligned:
            return Status.NOT_ALIGNED
        if self.buffer.versions != (c.poly_version, c.lut_version):
            return Status.STALE_CAPTURE
        return None

    def _do_solve(self, c, cmd, o):
        if c.state not in (State.IDLE, State.POLY) or c.lut_staged:
            return Status.STATE
        failed = self._fit_checks(c)
        if failed is not None:
            return failed
        if self._measure(c, o.ep, test=not o.singular):
            return Status.ROLLED_BACK
        self._end_lease(c.channel)
        if o.singular:
            return Status.SINGULAR
        c.poly_staged = True
        c.shadow_previous = False
        c.staged_baseline = o.ep
        c.poly_pairing[1 - c.poly_select] = c.pairing
        return Status.OK

    def _do_lms(self, c, cmd, o):
        if c.state == State.IDLE or (c.state == State.POLY and not c.converged):
            return Status.NOT_CONVERGED
        if c.poly_staged:
            return Status.STATE
        failed = self._fit_checks(c)
        if failed is not None:
            return failed

        # Adapted ahead of the rise test, because a SINGULAR result skips the convergence test
        start = self.table_copy(c.channel)
        singular = o.singular
        if o.aligned is None or start == UNKNOWN:
            result = None
        else:
            samples = lms_samples(*o.aligned, self.nodes)
            result = adapt(samples, start, cmd.arg >> 8 & 0x3F, cmd.param & 0xFF)
            singular = result.singular

        if self._measure(c, o.ep, test=not singular):
            return Status.ROLLED_BACK
        self._end_lease(c.channel)
        c.last_lms = result
        if singular:
            return Status.SINGULAR
        c.lut_banks[1 - c.lut_select] = UNKNOWN if result is None else result.table
        c.lut_staged = True
        c.shadow_previous = False
        c.staged_baseline = o.ep
        return Status.OK

    def _do_commit(self, c, cmd, o, next_index=None):
        if not (c.poly_staged or c.lut_staged):
            return Status.NOTHING_STAGED
        if (cmd.arg & 3) == At.SAMPLE and next_index is not None and not commit_in_range(cmd.param, next_index):
            return Status.LATE
        if o.commit != "ok":
            return Status.TIMEOUT
        c.unverified_prev_state = c.state
        if c.poly_staged:
            c.poly_staged = False
            c.poly_version += 1
            c.round += 1
            c.poly_select ^= 1
            c.unverified_stage = STAGE_POLY
            if c.state == State.IDLE:
                c.state = State.POLY
        else:
            c.lut_staged = False
            c.lut_version += 1
            c.lut_select ^= 1
            c.unverified_stage = STAGE_LUT
            if c.state == State.POLY:
                c.state = State.TABLE
        c.shadow_previous = True
        c.unverified = True
        c.unverified_baseline = c.staged_baseline
        return Status.OK

    def _do_verify(self, c, cmd, o):
        if c.state not in (State.POLY, State.TABLE, State.TRACKING):
            return Status.STATE
        if c.last_capture is None:
            return Status.NO_CAPTURE
        if c.last_win is None:
            return Status.NOT_ALIGNED
        result = self._capture(c, o)
        if result != Status.OK:
            return result
        result = self._align(c, o)
        if result != Status.OK:
            if c.unverified:
                self._rollback(c)
                return Status.ROLLED_BACK
            return result
        if self._measure(c, o.ep):
            return Status.ROLLED_BACK
        return Status.OK

    def _do_status(self, c, cmd, o):
        c.snap_status = c.status_word(self.buffer)
        c.snap_ep = c.ep
        return Status.OK

    def _do_clear(self, c, cmd, o):
        ch = c.channel
        self.chan[ch] = ChannelState(ch)
        self.chan[ch].last_capture = c.last_capture
        self.chan[ch].last_win = c.last_win
        self.chan[ch].snap_status = c.snap_status
        self.chan[ch].snap_ep = c.snap_ep
        self.chan[ch].lut_select = c.lut_select
        self.chan[ch].poly_select = c.poly_select
        self.chan[ch].pairing = c.pairing
        self._end_lease(ch)
        if self.buffer.channel == ch:
            self.buffer.valid = False
        return Status.OK


def commit_in_range(target, next_index):
    ahead = (target - next_index) % (1 << 32)
    return 1 <= ahead <= COMMIT_AHEAD_MAX
