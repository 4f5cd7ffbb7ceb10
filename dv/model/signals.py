import numpy as np
from scipy import signal as sps

SAMPLE_W = 16
FULL_SCALE = 1 << (SAMPLE_W - 1)

# PULSE SHAPING


def raised_cosine(beta=0.5, sps_=8, span=12):
    """Raised-cosine taps over span symbols, unit peak."""
    t = np.arange(-span * sps_ // 2, span * sps_ // 2 + 1) / sps_
    taps = np.sinc(t) * np.cos(np.pi * beta * t)
    denominator = 1.0 - (2.0 * beta * t) ** 2
    singular = np.isclose(denominator, 0.0)
    taps[~singular] /= denominator[~singular]
    taps[singular] = np.pi / 4 * np.sinc(1.0 / (2.0 * beta))
    return taps


def qam16_symbols(count, rng):
    levels = np.array([-3.0, -1.0, 1.0, 3.0])
    symbols = levels[rng.integers(0, 4, count)] + 1j * levels[rng.integers(0, 4, count)]
    return symbols / np.sqrt(10.0)


def qam16(samples, rms=0.2, sps_=8, beta=0.5, seed=1, return_symbols=False, periodic=False):
    """16-QAM shaped by a raised cosine, scaled to an RMS relative to full scale.

    A periodic signal is shaped by circular convolution, so that a record repeated end to end has no
    seam (samples must then be a multiple of sps_)."""
    rng = np.random.default_rng(seed)
    span = 12
    if periodic:
        symbols = qam16_symbols(samples // sps_, rng)
        upsampled = np.zeros(samples, dtype=complex)
        upsampled[::sps_] = symbols
        taps = raised_cosine(beta, sps_, span)
        kernel = np.zeros(samples)
        kernel[:len(taps)] = taps
        kernel = np.roll(kernel, -(len(taps) // 2))
        x = np.fft.ifft(np.fft.fft(upsampled) * np.fft.fft(kernel))
        scale = rms / np.sqrt(np.mean(np.abs(x) ** 2))
        return (x * scale, symbols, scale, 0) if return_symbols else x * scale
    count = samples // sps_ + span + 2
    symbols = qam16_symbols(count, rng)
    upsampled = np.zeros(count * sps_, dtype=complex)
    upsampled[::sps_] = symbols
    shaped = np.convolve(upsampled, raised_cosine(beta, sps_, span))
    start = span * sps_
    x = shaped[start:start + samples]
    scale = rms / np.sqrt(np.mean(np.abs(x) ** 2))
    if return_symbols:
        first = start - span * sps_ // 2
        return x * scale, symbols, scale, first
    return x * scale


def multicarrier_qam(samples, carriers=4, spacing=0.1, rms=0.2, sps_=16, beta=0.5, seed=2):
    """Sum of 16-QAM carriers at offsets spacing * (k - (carriers - 1) / 2) of the sample rate."""
    n = np.arange(samples)
    total = np.zeros(samples, dtype=complex)
    for k in range(carriers):
        offset = spacing * (k - (carriers - 1) / 2)
        carrier = qam16(samples, 1.0, sps_, beta, seed + 17 * k)
        total += carrier * np.exp(2j * np.pi * offset * n)
    return total * rms / np.sqrt(np.mean(np.abs(total) ** 2))


def occupied_bandwidth(sps_=8, beta=0.5):
    return (1.0 + beta) / sps_


# FIXED POINT


def to_fixed(x, width=SAMPLE_W):
    """Complex floats (full scale 1.0) to saturated signed I and Q integers."""
    full = 1 << (width - 1)
    i = np.clip(np.round(np.real(x) * full), -full, full - 1).astype(np.int64)
    q = np.clip(np.round(np.imag(x) * full), -full, full - 1).astype(np.int64)
    return i, q


def from_fixed(i, q, width=SAMPLE_W):
    return (np.asarray(i, dtype=float) + 1j * np.asarray(q, dtype=float)) / (1 << (width - 1))


def pack(i, q, width=SAMPLE_W):
    mask = (1 << width) - 1
    return ((np.asarray(q, dtype=np.int64) & mask) << width) | (np.asarray(i, dtype=np.int64) & mask)


def unpack(word, width=SAMPLE_W):
    word = np.asarray(word, dtype=np.int64)
    mask = (1 << width) - 1
    i = word & mask
    q = (word >> width) & mask
    i = np.where(i >= 1 << (width - 1), i - (1 << width), i)
    q = np.where(q >= 1 << (width - 1), q - (1 << width), q)
    return i, q


# MEASUREMENTS


def psd(x, segment=1024):
    freq, power = sps.welch(x, fs=1.0, window="hann", nperseg=segment, return_onesided=False,
                            detrend=False, scaling="density")
    order = np.argsort(freq)
    return freq[order], power[order]


def aclr_db(x, bandwidth=None, spacing=None, segment=1024):
    """Worse adjacent-channel leakage ratio in dB (main over adjacent, larger is better)."""
    bandwidth = bandwidth or occupied_bandwidth()
    spacing = spacing or bandwidth
    freq, power = psd(x, segment)

    def band(centre):
        sel = np.abs(freq - centre) <= bandwidth / 2
        return power[sel].sum()

    main = band(0.0)
    return 10.0 * np.log10(main / max(band(-spacing), band(spacing)))


def best_gain(measured, reference):
    return np.vdot(measured, reference) / np.vdot(measured, measured)


def evm(measured, reference):
    """RMS error after the best complex gain, relative to the reference RMS."""
    fitted = measured * best_gain(measured, reference)
    return np.sqrt(np.mean(np.abs(fitted - reference) ** 2) / np.mean(np.abs(reference) ** 2))


def papr_db(x, probability=1e-3):
    power = np.abs(x) ** 2
    return 10.0 * np.log10(np.quantile(power, 1.0 - probability) / power.mean())
