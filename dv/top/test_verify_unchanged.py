import cocotb
import numpy as np

from model import control, lms, verify_stats
from model.control import ControlModel, State, Status
from tb_control import Bench
from tb_loop import AdaptingChannel, start_loop

CAPTURE_LEN = 1024
ALIGN_WINDOW = 64
CONVERGE_ROUNDS = 6
SHORT_TRIALS = 4

# An LMS with mu 2^-31 changes no node by as much as half a step of the 18-bit table, so it stages a
# table equal to the active one. This is the only way firmware can stage an unchanged bank.
STILL_MU = 31
STILL_SWEEPS = 1


async def unchanged_bank_trials(dut, trials):
    """VERIFYs of a table candidate equal to the active table, on a converged polynomial."""
    bench = Bench(dut)
    loop = await start_loop(bench)
    ch = 1 % bench.channels
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, ch)
    c = model.chan[ch]

    # Polynomial to convergence
    for _ in range(CONVERGE_ROUNDS):
        await chan.poly_round(CAPTURE_LEN, ALIGN_WINDOW)
        if c.converged:
            break
    assert c.converged, f"polynomial not converged after {c.round} kept rounds, EPs {c.kept_eps}"

    # Trials
    margin = control.bits_f32(await bench.read_reg("VERIFY_MARGIN"))
    floor = control.bits_f32(await bench.read_reg("VERIFY_FLOOR"))
    trials_seen = []
    for number in range(trials):
        await chan.step(control.capture(ch, CAPTURE_LEN, trig_tdd=True))
        await chan.step(control.align(ch, ALIGN_WINDOW))
        record, _ = await chan.lms(STILL_MU, STILL_SWEEPS, f"LMS {number + 1}")
        assert record.status == Status.OK, f"trial {number + 1}: LMS {Status(record.status).name}"
        baseline = await bench.ep(ch)
        active = lms.table_nodes(await chan.table_words(control.COEF_LUT_ACTIVE))
        staged = lms.table_nodes(await chan.table_words(control.COEF_LUT_SHADOW))
        assert np.array_equal(active, staged), f"trial {number + 1}: the staged table differs from the active one"

        await chan.commit()
        record = await chan.verify()
        assert record.status in (Status.OK, Status.ROLLED_BACK), f"trial {number + 1}: VERIFY {Status(record.status).name}"
        ep = await bench.ep(ch)
        rolled = record.status == Status.ROLLED_BACK
        assert rolled == verify_stats.rolls_back(baseline, ep, margin, floor), (
            f"trial {number + 1}: VERIFY {Status(record.status).name} with EP {ep:.4e} against baseline {baseline:.4e}")
        trials_seen.append((rolled, baseline, ep))
        bench.log.info(f"trial {number + 1}: {Status(record.status).name}, baseline {baseline:.3e}, EP {ep:.3e}, "
                       f"ratio {ep / baseline:.2f}, state {State(c.state).name}")
    loop.stop()

    rolled = sum(r for r, _, _ in trials_seen)
    ratios = np.array([ep / baseline for _, baseline, ep in trials_seen])
    text = (f"unchanged bank: {rolled} of {trials} rolled back, EP ratio VERIFY/baseline min {ratios.min():.2f} "
            f"median {np.median(ratios):.2f} max {ratios.max():.2f} ("
            + ", ".join(f"{r:.2f}" for r in ratios) + f"), rise limit at {1 + margin:.3f} times plus {floor:.1e}")
    bench.log.info(text)
    assert not chan.errors, "; ".join(chan.errors)
    return rolled, text


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def verify_keeps_unchanged_bank(dut):
    rolled, text = await unchanged_bank_trials(dut, SHORT_TRIALS)
    assert rolled == 0, text
