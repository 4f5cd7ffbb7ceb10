import cocotb
import numpy as np

from model import align, control
from model.control import ControlModel, Status
from tb_control import Bench
from tb_lms import expect
from tb_loop import LAT_PORT, AdaptingChannel, configure_channels, qam_loop, wait_loop

CHANNEL = 0
CAPTURE_LEN = 2048
WIN = 16
EP_PEAK_OFF = 0xFFFF  # above full scale, so EP sums every sample
Y_MAX = (1 << 17) - 1
Y_MIN = -(1 << 17)

# A weak observation with four strong outliers on the axes, placed well behind the samples of the delay
# search. The gain normalisation scales the weak observation up by about 45, so each outlier lands
# beyond the 18-bit range of the aligned observation, one on each rail of each component.
ADC_SCALE = 0.1
SPIKE_LEVEL = 4500  # ADC counts
SPIKE_OFFSETS = (1000, 1150, 1300, 1450)  # source rows after the row presented at the push
SPIKE_DIRECTIONS = (1, -1, 1j, -1j)
PUSH_ROW = 10240


class SpikedAmplifier:
    """The channel's PA, with the output of each spike row replaced by a fixed outlier."""

    def __init__(self, loop, inner, spikes):
        self.loop = loop
        self.inner = inner
        self.spikes = spikes

    def stream(self, x):
        first = self.loop.processed
        y = self.inner.stream(x)
        rows = self.loop.input_index(np.arange(first, first + len(y)) - LAT_PORT)
        for row, value in self.spikes.items():
            y = np.where(rows == row, value, y)
        return y


class ClampChannel(AdaptingChannel):
    """Keeps the capture image and its alignment, for the unclamped comparison."""

    image = None
    alignment = None

    async def observe(self, length=None, win=None):
        from tb_loop import read_capture

        c = self.model.chan[self.ch]
        length = c.last_capture[0] if length is None else length
        win = c.last_win if win is None else win
        self.image, self.capture_start = await read_capture(self.bench, self.loop, self.ch, length,
                                                            self.capture_pushed)
        self.alignment = align.align(self.image, win, self.corr_len, self.min_peak, self.ep_peak)
        if self.alignment.status != align.ALIGN_OK:
            self.aligned = None
            return self.alignment
        self.aligned = align.stream(self.image, self.alignment)
        self.log.info(f"ch{self.ch} capture at loop cycle {self.capture_start}: lag {self.alignment.lag}, "
                      f"fraction {self.alignment.mu}, gain {self.alignment.gain}, EP {self.model_ep():.3e}")
        return self.alignment

    def unclamped(self):
        """y~ of the same capture and alignment without the 18-bit saturation."""
        count = self.image.length
        start = align.A0 + self.alignment.lag
        yi = np.asarray(self.image.obs_i[start:start + count], dtype=np.int64)
        yq = np.asarray(self.image.obs_q[start:start + count], dtype=np.int64)
        g_re, g_im = self.alignment.gain
        half = 1 << (align.GAIN_ONE_SHIFT - 1)
        return ((g_re * yi - g_im * yq + half) >> align.GAIN_ONE_SHIFT,
                (g_re * yq + g_im * yi + half) >> align.GAIN_ONE_SHIFT)


@cocotb.test(timeout_time=1500, timeout_unit="ms")
async def aligned_observation_clamps(dut):
    """Outliers in a weak observation drive the aligned observation y~ past both ends of its 18-bit
    range in SOLVE. The EP of the block must equal the model's, which clamps y~, and the model's EP
    without the clamp must differ from it, so that the check depends on the clamp."""
    bench = Bench(dut)
    await bench.start()
    loop = qam_loop(bench, rms=0.5, obo_db=6.0, adc_scale=ADC_SCALE)
    scale = 1.0 / ADC_SCALE * SPIKE_LEVEL / 8192
    spikes = {PUSH_ROW + offset: scale * direction for offset, direction in zip(SPIKE_OFFSETS, SPIKE_DIRECTIONS)}
    path = loop.paths[CHANNEL]
    path.pa = SpikedAmplifier(loop, path.pa, spikes)
    loop.start()
    await configure_channels(bench)
    await bench.write_reg("EP_PEAK", EP_PEAK_OFF)
    await wait_loop(bench, loop, 9000)

    model = ControlModel(bench.channels)
    chan = ClampChannel(bench, loop, model, CHANNEL, ep_peak=EP_PEAK_OFF)
    while not PUSH_ROW - 16 <= loop.input_index(loop.cycle) <= PUSH_ROW:
        await bench.cycles(8 if loop.input_index(loop.cycle) >= PUSH_ROW - 64 else 64)
    await expect(chan, control.capture(CHANNEL, CAPTURE_LEN), Status.OK)
    await chan.step(control.align(CHANNEL, WIN))
    await chan.step(control.solve(CHANNEL))
    loop.stop()
    assert not chan.errors, "; ".join(chan.errors)
    assert chan.aligned is not None, "the model found no alignment of the capture"

    # The capture holds every outlier, and each one reaches a rail of y~ in the model
    x_i, x_q, y_i, y_q = (np.asarray(part, dtype=np.int64) for part in chan.aligned)
    rails = {"re high": int(np.sum(y_i == Y_MAX)), "re low": int(np.sum(y_i == Y_MIN)),
             "im high": int(np.sum(y_q == Y_MAX)), "im low": int(np.sum(y_q == Y_MIN))}
    dut._log.info(f"samples of y~ on the rails: {rails}")
    assert all(rails.values()), f"the capture does not take y~ to both rails of both components: {rails}"

    clamped = align.error_power(x_i, x_q, y_i, y_q, peak=EP_PEAK_OFF)
    raw_i, raw_q = chan.unclamped()
    unclamped = align.error_power(x_i, x_q, raw_i, raw_q, peak=EP_PEAK_OFF)
    dut._log.info(f"model EP {clamped:.6e} with the clamp, {unclamped:.6e} without")
    assert abs(unclamped - clamped) > 100 * AdaptingChannel.EP_TOLERANCE * clamped, \
        "the EP check cannot tell a clamped y~ from an unclamped one"
