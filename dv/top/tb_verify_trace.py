import os
import pickle
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from model import align, control, lsq, verify_stats
from model.control import Op
from tb_loop import LAT_TAP, LAT_TAP_TO_OUT, as_int, obs_memory_word

HEAD_WORDS = 16
START_SEARCH = 256  # loop cycles either side of the first reference write
TX_OFFSETS = range(-2, 3)  # slack on the tap-to-output latency when the active bank is identified


def signed(handle):
    width = len(handle)
    value = as_int(handle)
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class CaptureRecord:
    """One capture of the traced channel, as the block saw it and as the model finds it."""

    start: int  # loop cycle of reference address 0
    length: int
    first_row: int  # source row of analysis sample 0
    tdd_low: int  # samples of the window with the channel's TDD flag low
    wrong_tags: int  # observation words of the window not valid for the channel
    block: tuple  # lag, coarse, fraction, gain of the block's alignment
    model: tuple  # the same from the model on the same buffers
    block_ep: float = 0.0
    model_ep: float = 0.0  # EP of the model's own alignment
    replayed_ep: float = 0.0  # EP with the block's lag and fraction, gain fitted by the model
    bank_error: dict = field(default_factory=dict)  # tx_out against each bank, relative rms
    tx_offset: int = 0

    def text(self):
        bank = ", ".join(f"{name} {value:.2e}" for name, value in self.bank_error.items())
        return (f"start {self.start} (row {self.first_row}), TDD low {self.tdd_low}, wrong tags "
                f"{self.wrong_tags}; block lag {self.block[0]} coarse {self.block[1]} mu {self.block[2]} "
                f"gain {self.block[3]}; model lag {self.model[0]} coarse {self.model[1]} mu {self.model[2]} "
                f"gain {self.model[3]}; EP block {self.block_ep:.4e}, model {self.model_ep:.4e}, "
                f"model at the block's alignment {self.replayed_ep:.4e}; tx_out against {bank} "
                f"(offset {self.tx_offset})")


class CaptureTracer:
    """Watches the reference writes of the capture unit and the alignment results without touching APB,
    so that a traced run keeps the command timing of an untraced one."""

    def __init__(self, bench, loop, channel):
        self.bench = bench
        self.loop = loop
        self.ch = channel
        self.top = bench.dut.dut
        self.heads = []
        self.ep_peak = control.GLOBAL["EP_PEAK"].reset
        self.corr_len = control.GLOBAL["ALIGN_CORR_LEN"].reset
        self.min_peak = control.GLOBAL["ALIGN_MIN_PEAK"].reset
        self.path = loop.paths[channel].pa
        self.source = loop.source.x[:, channel]
        self.task = cocotb.start_soon(self._watch())

    def stop(self):
        self.task.cancel()

    async def _watch(self):
        cap = self.top.u_cap
        while True:
            await RisingEdge(cap.ref_we_q)
            hint = self.loop.cycle
            words = []
            while len(words) < HEAD_WORDS:
                await FallingEdge(self.bench.dut.clk)
                if as_int(cap.ref_we_q) and as_int(cap.ref_addr_q) == len(words):
                    words.append(as_int(cap.ref_wdata_q))
                elif not as_int(cap.ref_we_q):
                    break
            if len(words) == HEAD_WORDS:
                self.heads.append((hint, words))

    def block_alignment(self):
        unit = self.top.u_align
        return (signed(unit.lag_q), signed(unit.coarse_q), signed(unit.fraction_q),
                (signed(unit.gain_re_q), signed(unit.gain_im_q)))

    # CAPTURE IMAGE

    def find_start(self, hint, words):
        loop = self.loop
        for c in sorted(range(hint - START_SEARCH, hint + START_SEARCH), key=lambda c: abs(c - hint)):
            if all(loop.reference_tap(self.ch, c + a) == words[a] for a in range(HEAD_WORDS)):
                return c
        raise AssertionError(f"ch{self.ch}: reference writes near loop cycle {hint} match no run of the tap")

    def image(self, start, length, loop_delay):
        width = length + control.CAP_MARGIN
        ref = [self.loop.reference_tap(self.ch, start + a) for a in range(width)]
        obs = []
        wrong = 0
        for a in range(width):
            valid, tdest, data = self.loop.obs_sent[start + a + loop_delay]
            wrong += not (valid and tdest == self.ch)
            obs.append(obs_memory_word(data))
        return align.CaptureImage.from_words(ref, obs, length), wrong

    # ONE CAPTURE

    def trace(self, head, block, length, win, block_ep, banks, loop_delay):
        """Record of one capture, with block the block's alignment of it, block_ep the EP the block
        reported for it and banks the candidate banks by name, for telling which one drove tx_out."""
        hint, words = head
        loop = self.loop
        start = self.find_start(hint, words)
        image, wrong = self.image(start, length, loop_delay)
        first_cycle = start + align.A0
        tdd_low = sum(1 for k in range(first_cycle, first_cycle + length)
                      if not loop.tdd_override.get(k - LAT_TAP, loop.tdd_words[loop.input_index(k - LAT_TAP)])
                      >> self.ch & 1)
        first_row = loop.input_index(first_cycle - LAT_TAP)

        found = align.align(image, win, self.corr_len, self.min_peak, self.ep_peak)
        model = (found.lag, found.coarse, found.mu, found.gain)
        model_ep = 0.0
        if found.status == align.ALIGN_OK:
            model_ep = align.error_power(*align.stream(image, found), peak=self.ep_peak)
        replayed = align.align_at(image, block[0], block[2], block[1], self.ep_peak)
        replayed_ep = 0.0
        if replayed.status == align.ALIGN_OK:
            replayed_ep = align.error_power(*align.stream(image, replayed), peak=self.ep_peak)

        record = CaptureRecord(start, length, first_row, tdd_low, wrong, block, model, block_ep, model_ep,
                               replayed_ep)
        record.bank_error, record.tx_offset = self.bank_errors(first_cycle, length, banks)
        return record

    def bank_errors(self, first_cycle, length, banks):
        """Relative rms difference of tx_out over the analysis window from each bank's float actuator."""
        n = len(self.source)
        twice = np.tile(self.source, 2)
        rows = (np.arange(length) + self.loop.input_index(first_cycle - LAT_TAP)) % n
        order, depth = self.bench.order, self.bench.depth
        best = None
        for offset in TX_OFFSETS:
            first = first_cycle + LAT_TAP_TO_OUT + offset
            words = [w >> (32 * self.ch) & 0xFFFFFFFF for w in self.loop.tx_raw[first:first + length]]
            tx = np.array([align.signed16(w) + 1j * align.signed16(w >> 16) for w in words]) / 32768.0
            errors = {}
            for name, coefs in banks.items():
                expected = lsq.actuator(twice, coefs, order, depth)[n + rows]
                errors[name] = float(np.sqrt(np.mean(np.abs(tx - expected) ** 2) / np.mean(np.abs(expected) ** 2)))
            if best is None or min(errors.values()) < min(best[0].values()):
                best = (errors, offset)
        return best

    def window_ep(self, coefs, record):
        """Floating-point EP of a bank over the rows of a capture window."""
        rows = record.first_row + np.arange(record.length)
        return verify_stats.window_ep(self.source, self.path, coefs, self.bench.order, self.bench.depth, rows)


class Excerpt:
    """Part of a per-cycle loop record, indexed by loop cycle as the whole record is."""

    def __init__(self, record, first, last):
        self.first = max(first, 0)
        self.items = list(record[self.first:last])

    def __getitem__(self, index):
        if isinstance(index, slice):
            return self.items[index.start - self.first:index.stop - self.first]
        return self.items[index - self.first]


def trace_folder():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    return Path(results).parent if results else Path.cwd()


class RefitTrace:
    """Trace of refit rounds: the SOLVE capture that gave the baseline and the VERIFY recapture."""

    def __init__(self, tracer, loop_delay, win, length):
        self.tracer = tracer
        self.loop_delay = loop_delay
        self.win = win
        self.length = length
        self.solve_block = None
        self.verify_block = None
        self.kept = None  # coefficients of the last kept bank
        self.lines = []
        self.errors = []

    def after(self, cmd, ep):
        """Called after every command of the traced channel, before the next is pushed."""
        if cmd.op == Op.ALIGN:
            self.solve_block = self.tracer.block_alignment()
        elif cmd.op == Op.VERIFY:
            self.verify_block = self.tracer.block_alignment()

    def save(self, number, decision, candidate):
        """Keeps what the trace reads of one refit, so that it can be analysed again without a rerun."""
        loop = self.tracer.loop
        heads = self.tracer.heads[-2:]
        first = min(hint for hint, _ in heads) - START_SEARCH
        last = max(hint for hint, _ in heads) + START_SEARCH + self.length + control.CAP_MARGIN + self.loop_delay + 64
        saved = {
            "number": number, "decision": decision, "candidate": candidate, "kept": self.kept, "heads": heads,
            "solve_block": self.solve_block, "verify_block": self.verify_block,
            "obs_sent": Excerpt(loop.obs_sent, first, last), "tx_raw": Excerpt(loop.tx_raw, first, last),
            "tdd_override": dict(loop.tdd_override), "input_offset": loop.input_offset,
        }
        with open(trace_folder() / f"refit_{number:02d}.pickle", "wb") as file:
            pickle.dump(saved, file)

    def refit(self, number, decision, candidate):
        """Traces one refit round after its VERIFY; candidate holds the committed coefficients.

        A failure of the analysis is logged and does not stop the run, because the decisions of the run
        stand without it."""
        try:
            self.save(number, decision, candidate)
            return self.analyse(number, decision, candidate)
        except Exception as error:  # noqa: BLE001
            self.tracer.bench.log.error(f"refit {number}: trace failed: {error!r}")
            self.errors.append(f"refit {number}: {error!r}")
            return None
        finally:
            if not decision.rolled_back:
                self.kept = candidate

    def analyse(self, number, decision, candidate):
        tracer = self.tracer
        banks = {"candidate": candidate, "kept": self.kept}
        verify = tracer.trace(tracer.heads[-1], self.verify_block, self.length, self.win, decision.ep, banks,
                              self.loop_delay)
        baseline = tracer.trace(tracer.heads[-2], self.solve_block, self.length, self.win, decision.baseline,
                                {"kept": self.kept}, self.loop_delay)

        window = {
            "candidate on the VERIFY rows": tracer.window_ep(candidate, verify),
            "kept on the VERIFY rows": tracer.window_ep(self.kept, verify),
            "kept on the SOLVE rows": tracer.window_ep(self.kept, baseline),
        }
        lines = [f"refit {number} SOLVE capture: {baseline.text()}",
                 f"refit {number} VERIFY capture: {verify.text()}",
                 f"refit {number} float EP by window: "
                 + ", ".join(f"{name} {value:.4e}" for name, value in window.items())]
        self.lines += lines
        for line in lines:
            tracer.bench.log.info(line)
        return baseline, verify, window
