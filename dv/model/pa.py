import numpy as np
from scipy.optimize import brentq

OBS_W = 14
OBS_FULL = 1 << (OBS_W - 1)
PHI0 = np.pi / 6
MEMORY_TAPS = (1.0, 0.12 - 0.06j, 0.04 + 0.03j)

# POWER AMPLIFIER


def twt(x):
    """TWT AM/AM 2r/(1+r^2) and AM/PM 2r^2/(1+r^2) times pi/6, saturated output 1 at r = 1."""
    r = np.abs(x)
    gain = 2.0 / (1.0 + r ** 2)
    phase = 2.0 * r ** 2 / (1.0 + r ** 2) * PHI0
    return x * gain * np.exp(1j * phase)


def obo_drive(x, obo_db=2.0, probability=1e-3, pre_taps=(1.0,)):
    """Drive scale that puts the peak TWT output power (at the CCDF probability) obo_db below saturation.

    The backoff is taken at the peak because at a mean backoff of 2 dB the 16-QAM peaks would sit
    beyond saturation, where no predistorter can reach."""
    target = 10.0 ** (-obo_db / 10.0)
    x = np.convolve(np.asarray(x, dtype=complex), np.asarray(pre_taps, dtype=complex))[:len(x)]

    def excess(scale):
        return np.quantile(np.abs(twt(scale * x)) ** 2, 1.0 - probability) - target

    return brentq(excess, 1e-3, 1.0 / np.abs(x).max())


class PowerAmplifier:
    """Optional filter ahead of the TWT, the TWT, then a three-tap memory filter, fed with samples of
    full scale 1.0."""

    def __init__(self, drive, taps=MEMORY_TAPS, pre_taps=(1.0,)):
        self.drive = drive
        self.taps = np.asarray(taps, dtype=complex)
        self.pre_taps = np.asarray(pre_taps, dtype=complex)
        self.history = np.zeros(len(self.taps) - 1, dtype=complex)
        self.pre_history = np.zeros(len(self.pre_taps) - 1, dtype=complex)

    def block(self, x):
        """Stateless response to a whole record, with a zero history."""
        x = np.asarray(x, dtype=complex)
        driven = np.convolve(x, self.pre_taps)[:len(x)]
        return np.convolve(twt(self.drive * driven), self.taps)[:len(x)]

    def stream(self, x):
        """Response to the next samples of a continuous stream."""
        data = np.concatenate([self.pre_history, np.asarray(x, dtype=complex)])
        driven = np.convolve(data, self.pre_taps, mode="valid")
        self.pre_history = data[len(data) - len(self.pre_history):]
        compressed = np.concatenate([self.history, twt(self.drive * driven)])
        out = np.convolve(compressed, self.taps, mode="valid")
        self.history = compressed[len(compressed) - len(self.history):]
        return out

    def small_signal_gain(self):
        return 2.0 * self.drive * self.taps.sum() * self.pre_taps.sum()


class SupplyLineAmplifier:
    """TWT whose gain and phase follow its supply line, then the three-tap memory filter.

    The line droops with the change of the drive envelope around each sample, a short FIR of |x| whose
    taps sum to zero, so the static AM/AM and AM/PM stay those of the TWT."""

    LINE_TAPS = (0.6, 0.0, -0.4, -0.2)  # |x| at n+1, n, n-1 and n-2
    GAIN_DROOP = 0.5
    PHASE_TURN = 1.0  # rad

    def __init__(self, drive, taps=MEMORY_TAPS):
        self.drive = drive
        self.taps = np.asarray(taps, dtype=complex)
        self.line = np.asarray(self.LINE_TAPS)
        self.envelope_history = np.zeros(2)
        self.pending = 0.0j
        self.history = np.zeros(len(self.taps) - 1, dtype=complex)

    def modulate(self, driven, envelope):
        """TWT output of the driven samples, where envelope holds |driven| from two samples before the first
        to one after the last."""
        line = np.convolve(envelope, self.line, mode="valid")
        return twt(driven) * (1.0 - self.GAIN_DROOP * line) * np.exp(1j * self.PHASE_TURN * line)

    def core(self, x):
        driven = self.drive * np.asarray(x, dtype=complex)
        return self.modulate(driven, np.concatenate([[0.0, 0.0], np.abs(driven), [0.0]]))

    def block(self, x):
        """Stateless response to a whole record, with a zero history and silence after it."""
        return np.convolve(self.core(x), self.taps)[:len(x)]

    def stream(self, x):
        """Response to the next samples of a continuous stream. It comes one sample late, because the line
        reads one sample ahead."""
        driven = np.concatenate([[self.pending], self.drive * np.asarray(x, dtype=complex)])
        envelope = np.concatenate([self.envelope_history, np.abs(driven)])
        compressed = np.concatenate([self.history, self.modulate(driven[:-1], envelope)])
        self.pending = driven[-1]
        self.envelope_history = envelope[-3:-1]
        out = np.convolve(compressed, self.taps, mode="valid")
        self.history = compressed[len(compressed) - len(self.history):]
        return out


def supply_line_drive(x, obo_db=2.0, probability=1e-3):
    """Drive that puts the peak output power of SupplyLineAmplifier obo_db below saturation, as obo_drive."""
    target = 10.0 ** (-obo_db / 10.0)
    x = np.asarray(x, dtype=complex)

    def excess(scale):
        return np.quantile(np.abs(SupplyLineAmplifier(scale, (1.0,)).core(x)) ** 2, 1.0 - probability) - target

    return brentq(excess, 1e-3, 1.0 / np.abs(x).max())


# CONVERTERS AND DELAY


def adc(y, scale):
    """14-bit signed observation ADC, full scale 2^13, y times scale at full scale 1.0."""
    i = np.clip(np.round(np.real(y) * scale * OBS_FULL), -OBS_FULL, OBS_FULL - 1).astype(np.int64)
    q = np.clip(np.round(np.imag(y) * scale * OBS_FULL), -OBS_FULL, OBS_FULL - 1).astype(np.int64)
    return i, q


def pack_obs(i, q):
    mask = (1 << OBS_W) - 1
    return ((np.asarray(q, dtype=np.int64) & mask) << OBS_W) | (np.asarray(i, dtype=np.int64) & mask)


class FractionalDelay:
    """Windowed-sinc delay of CENTRE + fraction samples, streaming."""

    CENTRE = 8

    def __init__(self, fraction=0.0):
        n = np.arange(2 * self.CENTRE + 1) - self.CENTRE
        self.taps = np.sinc(n - fraction) * np.kaiser(len(n), 6.0)
        self.taps /= self.taps.sum()
        self.history = np.zeros(len(self.taps) - 1, dtype=complex)

    def stream(self, x):
        data = np.concatenate([self.history, np.asarray(x, dtype=complex)])
        out = np.convolve(data, self.taps, mode="valid")
        self.history = data[len(data) - len(self.history):]
        return out


class ObservationPath:
    """One transmitter's PA, the loop delay filter and the observation ADC, streaming."""

    def __init__(self, drive, fraction=0.0, adc_scale=0.7, taps=MEMORY_TAPS, gain=1.0, pre_taps=(1.0,)):
        self.pa = PowerAmplifier(drive, taps, pre_taps)
        self.delay = FractionalDelay(fraction)
        self.adc_scale = adc_scale
        self.gain = gain  # complex gain of the coupler and receiver

    def stream(self, x):
        y = self.pa.stream(x)
        i, q = adc(self.delay.stream(y) * self.gain, self.adc_scale)
        return pack_obs(i, q), y


# RF SWITCH


class Switch:
    """Observation switch: after a change of position or enable the output is noise for settle cycles."""

    def __init__(self, settle=96, seed=5):
        self.settle = settle
        self.position = None
        self.enabled = False
        self.quiet = 0
        self.rng = np.random.default_rng(seed)

    def step(self, position, enabled):
        if enabled and (not self.enabled or position != self.position):
            self.quiet = self.settle
        self.position = position
        self.enabled = enabled
        settling = self.quiet > 0
        if settling:
            self.quiet -= 1
        return settling

    def noise(self):
        i, q = self.rng.integers(-OBS_FULL, OBS_FULL, 2)
        return int(pack_obs(i, q))


def stream_paths(paths, x):
    """Column c of x through paths[c], as [path.stream(x[:, c]) for every path].

    The elementwise steps (the TWT, the ADC and the packing) are taken for all columns at once where the
    paths allow it, because on blocks of a few dozen samples the cost is in the calls, not the samples.
    Every sample goes through the same operations as in ObservationPath.stream, on arrays of the same
    layout, so the words and the PA output are bit for bit the same."""
    results = [None] * len(paths)
    plain = []
    for c, path in enumerate(paths):
        if type(path) is ObservationPath and type(path.pa) is PowerAmplifier:
            plain.append(c)
        else:
            results[c] = path.stream(x[:, c])
    if len(plain) < 2:
        for c in plain:
            results[c] = paths[c].stream(x[:, c])
        return results

    # PA INPUT FILTER AND DRIVE
    driven = np.empty((len(plain), x.shape[0]), dtype=complex)
    for row, c in enumerate(plain):
        amplifier = paths[c].pa
        data = np.concatenate([amplifier.pre_history, np.asarray(x[:, c], dtype=complex)])
        filtered = np.convolve(data, amplifier.pre_taps, mode="valid")
        amplifier.pre_history = data[len(data) - len(amplifier.pre_history):]
        driven[row] = amplifier.drive * filtered

    # TWT, MEMORY AND DELAY
    compressed_rows = twt(driven)
    outputs = []
    received = np.empty_like(driven)
    for row, c in enumerate(plain):
        path = paths[c]
        amplifier = path.pa
        compressed = np.concatenate([amplifier.history, compressed_rows[row]])
        y = np.convolve(compressed, amplifier.taps, mode="valid")
        amplifier.history = compressed[len(compressed) - len(amplifier.history):]
        outputs.append(y)
        received[row] = path.delay.stream(y) * path.gain

    # ADC
    scales = {paths[c].adc_scale for c in plain}
    if len(scales) == 1:
        words = pack_obs(*adc(received, scales.pop()))
    else:
        words = [pack_obs(*adc(received[row], paths[c].adc_scale)) for row, c in enumerate(plain)]
    for row, c in enumerate(plain):
        results[c] = (words[row], outputs[row])
    return results
