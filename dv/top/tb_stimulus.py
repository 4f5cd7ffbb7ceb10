import numpy as np

from model.build import CFR_TAPS, COEF_ONE, COEF_W, POLY_NODES

COEF_MAX = (1 << (COEF_W - 1)) - 1


def gap_pattern(rng, n, channel):
    """A different upstream gap pattern per channel: none, random, bursts, alternate, sparse."""
    kind = channel % 5
    if kind == 0:
        return np.ones(n, dtype=np.int64)
    if kind == 1:
        return (rng.random(n) > 0.2).astype(np.int64)
    if kind == 2:
        valid = np.ones(n, dtype=np.int64)
        k = 0
        while k < n:
            k += int(rng.integers(20, 200))
            valid[k:k + int(rng.integers(1, 40))] = 0
            k += 40
        return valid
    if kind == 3:
        return (np.arange(n) % 2).astype(np.int64)
    return (rng.random(n) > 0.7).astype(np.int64)


def random_iq(rng, n, unique=False, scale=1.0):
    """Uniform random 16-bit I and Q; with unique, no two samples are equal."""
    if unique:
        words = rng.choice(1 << 32, size=n, replace=False)
        i = (words & 0xFFFF).astype(np.int64)
        q = (words >> 16).astype(np.int64)
        i = np.where(i >= 32768, i - 65536, i)
        q = np.where(q >= 32768, q - 65536, q)
    else:
        i = rng.integers(-32768, 32768, n)
        q = rng.integers(-32768, 32768, n)
    if scale != 1.0:
        i = np.round(i * scale).astype(np.int64)
        q = np.round(q * scale).astype(np.int64)
    return i.astype(np.int64), q.astype(np.int64)


def gaussian_iq(rng, n, rms):
    """Complex Gaussian samples of the given rms amplitude (full scale 32768), saturated to 16 bits."""
    z = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) * rms / np.sqrt(2)
    i = np.clip(np.round(z.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(z.imag), -32768, 32767).astype(np.int64)
    return i, q


def quantize_gain(values):
    """Complex gains to 18-bit nodes, one = 2^15, as [nodes][2] integers."""
    values = np.asarray(values)
    i = np.clip(np.round(values.real * COEF_ONE), -COEF_MAX - 1, COEF_MAX).astype(np.int64)
    q = np.clip(np.round(values.imag * COEF_ONE), -COEF_MAX - 1, COEF_MAX).astype(np.int64)
    return np.stack([i, q], axis=-1)


def random_lut_table(rng, nodes, spread=0.3):
    """A smooth gain curve near unity with a random complex slope and bend."""
    r = np.linspace(0.0, 1.0, nodes)
    a = complex(*rng.normal(0, spread, 2))
    b = complex(*rng.normal(0, spread, 2))
    noise = rng.normal(0, 0.01, nodes) + 1j * rng.normal(0, 0.01, nodes)
    return [quantize_gain(1.0 + a * r + b * r * r + noise)]


def random_poly_table(rng, depth, spread=0.2):
    """Tap 0 near unity, the delayed taps small, all smooth in the envelope."""
    r = np.linspace(0.0, 1.0, POLY_NODES)
    table = []
    for tap in range(depth):
        base = 1.0 if tap == 0 else 0.0
        a = complex(*rng.normal(0, spread / (1 + 2 * tap), 2))
        b = complex(*rng.normal(0, spread / (1 + 2 * tap), 2))
        table.append(quantize_gain(base + a * r + b * r * r))
    return table


def random_cross_tables(rng, count, spread=0.1):
    """Cross tables, smooth in the envelope and small against tap 0."""
    r = np.linspace(0.0, 1.0, POLY_NODES)
    tables = []
    for _ in range(count):
        a = complex(*rng.normal(0, spread, 2))
        b = complex(*rng.normal(0, spread, 2))
        tables.append(quantize_gain(a * r + b * r * r))
    return tables


def sinc_pulse(cutoff, beta=6.0, centre_gain=1.0):
    """Kaiser-windowed sinc of 63 taps with tap 31 at centre_gain, one = 2^14."""
    k = np.arange(CFR_TAPS) - CFR_TAPS // 2
    shape = np.sinc(2 * cutoff * k) * np.kaiser(CFR_TAPS, beta)
    shape = shape / shape[CFR_TAPS // 2] * centre_gain
    taps = np.round(shape * (1 << 14)).astype(np.int64)
    return np.stack([taps, np.zeros_like(taps)], axis=-1)


def multicarrier_qam(rng, n, carriers, spacing, symbol_rate, rolloff, rms):
    """Sum of 16-QAM carriers with raised-cosine shaping, as complex floats of the given rms."""
    span = 8
    sps = int(round(1 / symbol_rate))
    t = np.arange(-span * sps, span * sps + 1) / sps
    with np.errstate(divide="ignore", invalid="ignore"):
        h = np.sinc(t) * np.cos(np.pi * rolloff * t) / (1 - (2 * rolloff * t) ** 2)
    h[~np.isfinite(h)] = np.pi / 4 * np.sinc(1 / (2 * rolloff))
    levels = np.array([-3, -1, 1, 3])
    total = np.zeros(n, dtype=complex)
    offsets = (np.arange(carriers) - (carriers - 1) / 2) * spacing
    for f in offsets:
        symbols = n // sps + 2 * span + 1
        sym = rng.choice(levels, symbols) + 1j * rng.choice(levels, symbols)
        up = np.zeros(symbols * sps, dtype=complex)
        up[::sps] = sym
        shaped = np.convolve(up, h)[span * sps:span * sps + n]
        total += shaped * np.exp(2j * np.pi * f * np.arange(n))
    return total / np.sqrt(np.mean(np.abs(total) ** 2)) * rms
