import logging
import os
from dataclasses import dataclass
from pathlib import Path

from cocotb.simtime import convert, get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus

import coverage_model
from tb_apb import QuietApbMaster
from tb_sample import start_clock

from model import control
from model.build import simulated_build
from model.control import GLOBAL, At, Command, Op, Record, chan_addr

CLOCK_PERIOD_PS = 2714
CLOCK_LOW_PS = CLOCK_PERIOD_PS // 2


def parameter(dut, name, default):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, TypeError, ValueError):
        return int(os.environ.get(f"HDP_{name}", default))


class Bench:
    """Clock, reset, APB and the command interface of hdp_top."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.channels = len(dut.tx_out_valid)
        self.order = parameter(dut, "POLY_ORDER", 5)
        self.depth = parameter(dut, "MEMORY_DEPTH", 3)
        self.nodes = parameter(dut, "LUT_NODES", 32)
        self.cross_terms = parameter(dut, "CROSS_TERMS", simulated_build().cross_terms)
        self.regs = control.RegisterFile(self.channels, self.order, self.depth, self.nodes, self.cross_terms)
        self.apb = None
        self.next_tag = 1
        self._first_edge = None
        self._period = convert(CLOCK_PERIOD_PS, "ps", to="step")
        self._low = convert(CLOCK_LOW_PS, "ps", to="step")

    # CLOCK AND RESET

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        dut.clk.value = 0
        for name in ("s_axis_tx_tdata", "s_axis_tx_tvalid", "tdd_tx_on", "s_axis_obs_tdata",
                     "s_axis_obs_tdest", "s_axis_obs_tvalid"):
            getattr(dut, name).value = 0
        for name in ("tb_standin", "tb_tbl_valid", "tb_arm", "tb_disarm", "tb_clear", "tb_pulse_valid"):
            if hasattr(dut, name):
                getattr(dut, name).value = 0
        if hasattr(dut, "loop"):
            dut.loop.run.value = 0
        self.apb = QuietApbMaster(ApbBus.from_entity(dut), dut.clk, timeout_max=20000)
        self.apb.log.setLevel(logging.WARNING)

        # Reset is driven before the first clock edge so that no checker sees a random rst_n
        await Timer(CLOCK_PERIOD_PS // 2, "ps")
        start_clock(dut, CLOCK_PERIOD_PS)
        self._first_edge = get_sim_time() + self._low
        coverage_model.attach(dut)
        await self.reset(reset_cycles)

    @property
    def cycle(self):
        """Rising edges of the clock since start, the one of this time step included."""
        if self._first_edge is None:
            return 0
        now = get_sim_time()
        return 0 if now < self._first_edge else (now - self._first_edge) // self._period + 1

    async def reset(self, cycles=8):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.regs.reset()
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        """Waits for the count-th rising edge from now, sleeping up to the falling edge before it."""
        if count <= 0:
            return
        if self._first_edge is not None and count > 1:
            falling = self._first_edge + (self.cycle + count - 1) * self._period - self._low
            delay = falling - get_sim_time()
            if delay > 0:
                await Timer(delay, "step")
        await RisingEdge(self.dut.clk)

    # REGISTER ACCESS

    async def read(self, addr, error=False):
        data = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, addr, data, error=False):
        await self.apb.write(addr, data & 0xFFFFFFFF, error_expected=error)

    async def read_reg(self, name, channel=None):
        addr = GLOBAL[name].offset if channel is None else chan_addr(channel, name)
        return await self.read(addr)

    async def write_reg(self, name, data, channel=None):
        addr = GLOBAL[name].offset if channel is None else chan_addr(channel, name)
        await self.write(addr, data)
        self.regs.write(addr, data)

    # COMMANDS

    def tag(self):
        value = self.next_tag
        self.next_tag = self.next_tag % 255 + 1
        return value

    async def push(self, cmd, error=False):
        """Push one command; the tag is assigned here when the command has none."""
        if cmd.tag == 0:
            cmd.tag = self.tag()
        word0, word1 = cmd.words()
        await self.write(GLOBAL["CMD_WORD0"].offset, word0)
        await self.write(GLOBAL["CMD_WORD1"].offset, word1, error=error)
        return cmd

    async def pop(self):
        return Record.from_word(await self.read(GLOBAL["COMPLETION"].offset))

    async def queue_status(self):
        word = await self.read(GLOBAL["QUEUE_STATUS"].offset)
        return word & 0x1F, word >> 8 & 0x1F, word >> 16 & 1

    async def collect(self, count, timeout_cycles=200000, poll=64):
        """Pop records until count have arrived; fails on timeout."""
        records = []
        start = self.cycle
        while len(records) < count:
            record = await self.pop()
            if record is not None:
                records.append(record)
                continue
            if self.cycle - start > timeout_cycles:
                raise AssertionError(f"{len(records)} of {count} completions within {timeout_cycles} cycles: "
                                     + ", ".join(str(r) for r in records))
            await self.cycles(poll)
        return records

    async def run(self, cmd, timeout_cycles=200000):
        """Push one command and wait for its record."""
        await self.push(cmd)
        try:
            record = (await self.collect(1, timeout_cycles))[0]
        except AssertionError as error:
            raise AssertionError(f"{control.Op(cmd.op).name} ch{cmd.channel} arg={cmd.arg:#x}: {error}") from None
        assert record.tag == cmd.tag and record.op == cmd.op, f"record {record} for {cmd}"
        return record

    async def expect(self, cmd, status, timeout_cycles=200000):
        record = await self.run(cmd, timeout_cycles)
        assert record.status == status, (
            f"{control.Op(cmd.op).name} ch{cmd.channel} arg={cmd.arg:#x} param={cmd.param:#x}: "
            f"expected {control.Status(status).name}, seen {control.Status(record.status).name}")
        return record

    async def channel_status(self, channel):
        return control.decode_status(await self.read_reg("STATUS", channel))

    async def ep(self, channel):
        return control.bits_f32(await self.read_reg("EP", channel))


def check_records(records, pushed, model_status):
    """Every pushed command has exactly one record with the model's status, in channel order."""
    by_tag = {}
    for record in records:
        assert record.tag not in by_tag, f"two records with tag {record.tag}: {by_tag.get(record.tag)}, {record}"
        by_tag[record.tag] = record
    errors = []
    for cmd in pushed:
        record = by_tag.get(cmd.tag)
        expected = model_status[cmd.tag]
        if record is None:
            errors.append(f"no record for tag {cmd.tag} ({control.Op(cmd.op).name} ch{cmd.channel})")
            continue
        if (record.status, record.op, record.channel) != (expected, cmd.op & 0xF, cmd.channel & 7):
            errors.append(f"tag {cmd.tag}: expected {control.Status(expected).name} op{cmd.op} ch{cmd.channel & 7}, "
                          f"seen {record}")
    for channel in range(8):
        order = [r.tag for r in records if r.channel == channel]
        pushed_order = [c.tag for c in pushed if (c.channel & 7) == channel and c.tag in by_tag]
        if order != pushed_order and all(c.channel < 8 for c in pushed if (c.channel & 7) == channel):
            errors.append(f"channel {channel} completed in order {order}, pushed {pushed_order}")
    assert len(records) == len(pushed), f"{len(records)} records for {len(pushed)} commands"
    assert not errors, "; ".join(errors)



# COMMAND SCRIPTS

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"

SCRIPT_FIELDS = {
    Op.CAPTURE: ("len", "trig"),
    Op.ALIGN: ("win",),
    Op.SOLVE: ("stage", "mode", "lambda"),
    Op.LMS: ("stage", "mu", "sweeps"),
    Op.COMMIT: ("at",),
    Op.VERIFY: (),
    Op.STATUS: (),
    Op.CLEAR: (),
}
STAGES = {"poly": 0, "lut": 1}
TRIGGERS = {"now": 0, "tdd_on": 1}
MODES = {"ila": 0, "two_pass": 1}
COMMIT_AT = {"now": At.NOW, "sample": At.SAMPLE, "next_tdd": At.NEXT_TDD}
READBACK = ("state", "round", "error power", "fault")


class ScriptError(ValueError):
    pass


@dataclass
class ScriptLine:
    number: int
    text: str
    cmd: Command
    readback: tuple = ()


def _number(text, bits, where):
    try:
        value = int(text, 0)
    except ValueError:
        raise ScriptError(f"{where}: {text!r} is not a number") from None
    if not 0 <= value < 1 << bits:
        raise ScriptError(f"{where}: {value} does not fit {bits} bits")
    return value


def _exponent(text, where):
    """Exponent e of a step written 2^-e."""
    if not text.startswith("2^-"):
        raise ScriptError(f"{where}: {text!r} is not written 2^-e")
    return _number(text[3:], 6, where)


def _choice(table, text, where):
    if text not in table:
        raise ScriptError(f"{where}: {text!r} is not one of {', '.join(table)}")
    return table[text]


def parse_command(text, number=0):
    """One script line as the command words of the interface specification, and what STATUS reads back."""
    where = f"line {number}"
    body, arrow, wanted = text.partition("->")
    words = body.split()
    if not words:
        raise ScriptError(f"{where}: no command")
    try:
        op = Op[words[0]]
    except KeyError:
        raise ScriptError(f"{where}: unknown command {words[0]!r}") from None
    if op == Op.NOP:
        raise ScriptError(f"{where}: unknown command {words[0]!r}")

    fields = {}
    for word in words[1:]:
        key, equals, value = word.partition("=")
        if not equals or not value or key in fields:
            raise ScriptError(f"{where}: cannot read {word!r}")
        fields[key] = value
    if "ch" not in fields:
        raise ScriptError(f"{where}: no channel")
    channel = _number(fields.pop("ch"), 4, where)
    if sorted(fields) != sorted(SCRIPT_FIELDS[op]):
        raise ScriptError(f"{where}: {op.name} takes ch and {', '.join(SCRIPT_FIELDS[op]) or 'nothing else'}, "
                          f"given {', '.join(fields) or 'nothing else'}")

    # Argument A and B
    arg = param = 0
    if op == Op.CAPTURE:
        arg = _number(fields["len"], 13, where)
        param = _choice(TRIGGERS, fields["trig"], where)
    elif op == Op.ALIGN:
        arg = _number(fields["win"], 7, where)
    elif op == Op.SOLVE:
        arg = (_choice(STAGES, fields["stage"], where) | _choice(MODES, fields["mode"], where) << 4
               | _exponent(fields["lambda"], where) << 8)
    elif op == Op.LMS:
        arg = _choice(STAGES, fields["stage"], where) | _exponent(fields["mu"], where) << 8
        param = _number(fields["sweeps"], 8, where)
    elif op == Op.COMMIT:
        at, colon, sample = fields["at"].partition(":")
        arg = int(_choice(COMMIT_AT, at, where))
        if (arg == At.SAMPLE) != bool(colon):
            raise ScriptError(f"{where}: at=sample needs the sample index, as at=sample:T, and only it")
        param = _number(sample, 32, where) if colon else 0

    readback = ()
    if arrow:
        if op != Op.STATUS:
            raise ScriptError(f"{where}: only STATUS reads anything back")
        readback = tuple(name.strip() for name in wanted.split(","))
        unknown = [name for name in readback if name not in READBACK]
        if unknown or not readback:
            raise ScriptError(f"{where}: STATUS reads back {', '.join(READBACK)}, given {wanted.strip()!r}")
    return ScriptLine(number, text.strip(), Command(op, channel, 0, arg, param), readback)


def read_script(name):
    """Every non-blank line of a command script in dv/tests/cases; # starts a comment."""
    lines = []
    for number, text in enumerate((CASES / name).read_text().splitlines(), 1):
        text = text.split("#", 1)[0]
        if text.strip():
            lines.append(parse_command(text, number))
    if not lines:
        raise ScriptError(f"{name}: no commands")
    return lines


def snapshot_fields(status_word, ep):
    """The STATUS read-back names of a script, from SNAP_STATUS and SNAP_EP."""
    fields = control.decode_status(status_word)
    return {"state": control.State(fields["state"]).name, "round": fields["round"], "error power": ep,
            "fault": fields["fault"]}
