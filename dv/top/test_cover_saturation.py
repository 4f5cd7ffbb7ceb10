import cocotb
import numpy as np

from model import control
from model.build import CFR_TAPS
from model.control import ControlModel, Status
from tb_control import Bench
from tb_lms import expect
from tb_loop import AdaptingChannel, configure_channels, qam_loop, wait_loop
from tb_sample import TAIL, Stimulus, check_channels, configure_cfr, prepared

DISABLED = 0x8000
ONE = 1 << 14  # pulse tap of gain 1.0
THRESHOLD = 16000
SEED = 5151


@cocotb.test()
async def cfr_output_saturates(dut):
    """A stage-1 pulse whose tap after the centre is -1.0 adds the cancellation of a peak to the next
    sample, which is near full scale in the same phase, so the stage output clips at both rails."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED)
    pulse = np.zeros((CFR_TAPS, 2), dtype=np.int64)
    pulse[CFR_TAPS // 2] = (ONE, 0)
    pulse[CFR_TAPS // 2 + 1] = (-ONE, 0)
    for channel in range(bench.channels):
        await configure_cfr(bench, models, channel, (THRESHOLD, DISABLED), (1, 1), (pulse, None))

    n = 2400
    stim = Stimulus(n, bench.channels)
    for channel in range(bench.channels):
        stim.valid[: n - TAIL, channel] = 1
    for number, cycle in enumerate(range(200, n - TAIL - 200, 150)):
        sign = 1 if number % 2 == 0 else -1
        phase = rng.uniform(-0.3, 0.3)
        for offset, amplitude in ((0, 32000), (1, 26000)):
            stim.i[cycle + offset, :] = int(round(sign * amplitude * np.cos(phase)))
            stim.q[cycle + offset, :] = int(round(sign * amplitude * np.sin(phase)))
    rec = await bench.run(stim)
    assert check_channels(models, stim, rec, dut._log) == 0

    # The input stays below 32001, so an output on a rail was clipped in the chain
    for channel in range(bench.channels):
        valid = rec.valid[:, channel] == 1
        high = int(np.sum(valid & (rec.i[:, channel] == 32767)))
        low = int(np.sum(valid & (rec.i[:, channel] == -32768)))
        dut._log.info("ch%d: %d samples at +full scale, %d at -full scale", channel, high, low)
        assert high > 0 and low > 0, f"ch{channel}: the stage output never reached both rails"


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def full_scale_observation(dut):
    """A transmit signal at 0.7 of full scale RMS, clipped in about a fifth of its samples, through
    CAPTURE, ALIGN and SOLVE on every channel, so that the fractional-delay filter, the aligned stream and
    the basis run into their limits. Statuses come from the control model and every EP from the
    floating-point model of the aligned capture."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench, rms=0.7, obo_db=6.0)
    loop.start()
    await configure_channels(bench)
    await wait_loop(bench, loop, 9000)
    model = ControlModel(bench.channels)
    errors = []
    for channel in range(bench.channels):
        chan = AdaptingChannel(bench, loop, model, channel)
        await expect(chan, control.capture(channel, 1024), Status.OK)
        await chan.step(control.align(channel, 16))
        await chan.step(control.solve(channel))
        errors += chan.errors
    loop.stop()
    assert not errors, "; ".join(errors)

