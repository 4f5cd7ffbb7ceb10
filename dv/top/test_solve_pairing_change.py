import cocotb
import numpy as np

from model import control, gmp
from model.control import ControlModel
from model.gmp import Structure
from tb_control import Bench
from tb_loop import AdaptingChannel, configure_channels, wait_loop
from tb_pairing_change import ila_after_cross_bank, two_pass_after_cross_bank  # noqa: F401
from test_xterm_adapt import (COEF_PAIRING_ACTIVE, LINEARIZATION_TERMS, ROUND_BUDGET, cross_terms, padded,
                              qam_pair_loop, round_cycles, staged_coefs)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def round_cycles_after_cross_bank(dut):
    """An ILA round with no cross term under 60,000 cycles after a committed bank with two, whose cross
    tables the replica load then converts."""
    bench = Bench(dut)
    await bench.start()
    count = await cross_terms(bench)
    loop = qam_pair_loop(bench, 2 % bench.channels, 3 % bench.channels)
    loop.start()
    await configure_channels(bench)
    await wait_loop(bench, loop, 9000)
    model = ControlModel(bench.channels, nodes=bench.nodes)
    chan = AdaptingChannel(bench, loop, model, 2 % bench.channels)

    with_terms = padded(LINEARIZATION_TERMS, count)
    cycles = await round_cycles(bench, chan, with_terms)
    bench.log.info(f"pairing {gmp.pairing_word(with_terms):#010x}: {cycles} cycles from CAPTURE to commit-ready")
    await chan.commit()
    active = await bench.read(control.WIN_COEF + control.WIN_COEF_STRIDE * chan.ch + COEF_PAIRING_ACTIVE)
    assert active == gmp.pairing_word(with_terms), f"active pairing {active:#010x} after the commit"

    no_terms = padded((), count)
    cycles = await round_cycles(bench, chan, no_terms)
    bench.log.info(f"no cross term after the bank with two: {cycles} cycles from CAPTURE to commit-ready, "
                   f"budget {ROUND_BUDGET}")
    coefs, cross = await staged_coefs(bench, chan.ch, Structure(bench.order, bench.depth, no_terms))
    loop.stop()
    assert np.any(coefs) and not np.any(cross), "the round staged no fit, or cross coefficients"
    assert cycles < ROUND_BUDGET, f"{cycles} cycles, budget {ROUND_BUDGET}"
