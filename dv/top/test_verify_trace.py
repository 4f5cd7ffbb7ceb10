import cocotb

from model import align, control
from model.control import Status
from tb_loop import LAT_TAP, LOOP_DELAY, tdd_off, wait_loop
from tb_verify_trace import CaptureTracer
from test_verify_stats import ALIGN_WINDOW, CAPTURE_LEN, VerifyTrials, start

TRACKING_LAMBDA = 16
ARM_CYCLES = 2048  # from now to a capture waiting for its trigger, with room to spare
FLUSH_CYCLES = 256
BEST_EP_RATIO_MAX = 1.25  # block EP over the least EP of the same capture, as test_ep_accuracy requires
FRACTION_STEP = 2

# Source rows of channel 1 at which the VERIFY windows start (analysis sample 0). The first three are
# rows where the model's coarse fraction misses the delay by more than the 32/256 that the probes can
# move it, the last one a row where it does not.
WINDOW_ROWS = (6468, 4804, 3268, 1092)


def best_ep(image, lag, peak):
    """Least EP of a capture over lags lag - 1 .. lag + 1 and every fraction step, with the model's gain."""
    best = None
    for trial_lag in (lag - 1, lag, lag + 1):
        for mu in range(-160, 161, FRACTION_STEP):
            found = align.align_at(image, trial_lag, mu, ep_peak=peak)
            if found.status != align.ALIGN_OK:
                continue
            ep = align.error_power(*align.stream(image, found), peak=peak)
            if best is None or ep < best[0]:
                best = (ep, trial_lag, mu)
    return best


async def placed_verify(chan, tracer, row):
    """VERIFY whose recapture starts its analysis window at a source row, by holding the channel's TDD
    flag low from now until the sample that lands at capture address 0."""
    loop = chan.loop
    first = (row - align.A0) % loop.source.length
    earliest = loop.cycle + ARM_CYCLES
    target = earliest + (first - loop.input_index(earliest)) % loop.source.length
    tdd_off(loop, chan.ch, loop.cycle, target - loop.cycle)

    # The samples already past the input still carry a high flag, so the push waits until they have left
    # the tap.
    await wait_loop(chan.bench, loop, loop.cycle + FLUSH_CYCLES)
    heads = len(tracer.heads)
    status, ep = await chan.step(control.verify(chan.ch))
    assert status == Status.OK, f"VERIFY at row {row}: {Status(status).name}"
    assert len(tracer.heads) == heads + 1, f"VERIFY at row {row}: no capture seen"
    return ep


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def verify_alignment_at_traced_windows(dut):
    """Bring-up round at lambda 2^-16, then VERIFYs placed on chosen windows of the source."""
    bench, loop = await start(dut)
    chan = VerifyTrials(bench, loop, 1 % bench.channels)
    tracer = CaptureTracer(bench, loop, chan.ch)
    status, _, _ = await chan.round(TRACKING_LAMBDA)
    assert status == Status.OK, f"bring-up VERIFY: {Status(status).name}"
    await wait_loop(bench, loop, loop.cycle + 64)

    errors = []
    for row in WINDOW_ROWS:
        block_ep = await placed_verify(chan, tracer, row)
        block = tracer.block_alignment()
        start_cycle = tracer.find_start(*tracer.heads[-1])
        image, wrong = tracer.image(start_cycle, CAPTURE_LEN, LOOP_DELAY)
        seen_row = loop.input_index(start_cycle + align.A0 - LAT_TAP)
        model = align.align(image, ALIGN_WINDOW, tracer.corr_len, tracer.min_peak, tracer.ep_peak)
        model_ep = align.error_power(*align.stream(image, model), peak=tracer.ep_peak)
        least, least_lag, least_mu = best_ep(image, block[0], tracer.ep_peak)
        bench.log.info(f"row {row} (window at row {seen_row}): block lag {block[0]} coarse {block[1]} mu {block[2]} "
                       f"EP {block_ep:.4e}; model lag {model.lag} coarse {model.coarse} mu {model.mu} EP "
                       f"{model_ep:.4e}; least EP {least:.4e} at lag {least_lag} mu {least_mu}, block over least "
                       f"{block_ep / least:.2f}")
        if seen_row != row or wrong:
            errors.append(f"row {row}: window at row {seen_row}, {wrong} observation words not for the channel")
        if (block[0], block[1], block[2]) != (model.lag, model.coarse, model.mu):
            errors.append(f"row {row}: block alignment {block[:3]}, model {(model.lag, model.coarse, model.mu)}")
        if abs(block_ep - model_ep) > 1e-5 * model_ep:
            errors.append(f"row {row}: EP {block_ep:.6e}, model {model_ep:.6e}")
        if block_ep > BEST_EP_RATIO_MAX * least:
            errors.append(f"row {row}: EP {block_ep:.3e} at mu {block[2]} (coarse {block[1]}) is {block_ep / least:.2f} "
                          f"times the least EP of the capture, {least:.3e} at mu {least_mu}")
    tracer.stop()
    loop.stop()
    assert not errors, "; ".join(errors)

