from dataclasses import dataclass

import numpy as np
from scipy import signal as sps

from tb_stimulus import sinc_pulse

SAMPLE_RATE = 368.64e6
SUBCARRIER_SPACING = 30e3
FFT_SIZE = 12288  # 30 kHz subcarriers at 368.64 Msps
CP_LENGTH = 864  # normal cyclic prefix, 144 samples at 61.44 Msps
CP_FIRST = 960  # first symbol of every half subframe, 16 samples longer at 61.44 Msps
PRB_SUBCARRIERS = 12
INSTANTANEOUS_BANDWIDTH = 75e6
FULL_SCALE = 32768


@dataclass(frozen=True)
class Carrier:
    offset: int  # centre, in subcarriers from the transmitter centre
    prbs: int
    qam: int = 256


# Three 25 MHz carriers side by side, 65 PRBs each, 73.4 MHz occupied
NR_CARRIERS = (Carrier(-834, 65), Carrier(0, 65), Carrier(834, 65))
CORESET_PRBS = 24


def occupied_edge(carriers=NR_CARRIERS):
    """Highest occupied frequency from the centre, in Hz."""
    return max(abs(c.offset) + c.prbs * PRB_SUBCARRIERS // 2 for c in carriers) * SUBCARRIER_SPACING


def qam_points(rng, count, order):
    side = int(round(np.sqrt(order)))
    levels = np.arange(side) * 2 - (side - 1)
    points = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return points / np.sqrt(2 * (side * side - 1) / 3)


def symbol_grid(rng, carriers, coreset_prbs):
    """Frequency-domain symbol of every carrier, QPSK in the first coreset_prbs PRBs or QAM in all."""
    grid = np.zeros(FFT_SIZE, dtype=complex)
    for carrier in carriers:
        width = carrier.prbs * PRB_SUBCARRIERS
        if coreset_prbs is None:
            data = qam_points(rng, width, carrier.qam)
        else:
            data = np.zeros(width, dtype=complex)
            data[: coreset_prbs * PRB_SUBCARRIERS] = qam_points(rng, coreset_prbs * PRB_SUBCARRIERS, 4)
        bins = (carrier.offset - width // 2 + np.arange(width)) % FFT_SIZE
        grid[bins] = data
    return grid


def nr_downlink(rng, samples, rms, carriers=NR_CARRIERS, coreset_prbs=CORESET_PRBS):
    """Downlink from the start of a slot, as complex floats of the given rms.

    Every resource element carries the same energy, so symbol 0 with PDCCH in a CORESET of
    coreset_prbs PRBs per carrier is quieter than the PDSCH symbols that follow it on every PRB.
    With coreset_prbs None every symbol is PDSCH.
    """
    symbols = []
    total = 0
    number = 0
    while total < samples:
        grid = symbol_grid(rng, carriers, coreset_prbs if number == 0 else None)
        body = np.fft.ifft(grid)
        prefix = CP_FIRST if number == 0 else CP_LENGTH
        symbols.append(np.concatenate([body[-prefix:], body]))
        total += prefix + FFT_SIZE
        number += 1
    z = np.concatenate(symbols)[:samples]
    return z / np.sqrt(np.mean(np.abs(z) ** 2)) * rms


def to_fixed(z):
    i = np.clip(np.round(z.real), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    q = np.clip(np.round(z.imag), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    return i, q


def band_pulse(carriers=NR_CARRIERS):
    """Kaiser-windowed lowpass whose edge is the occupied edge, tap 31 at one."""
    return sinc_pulse(occupied_edge(carriers) / SAMPLE_RATE)


def papr_db(z, probability=1e-3):
    power = np.abs(z) ** 2
    return 10 * np.log10(np.quantile(power, 1 - probability) / power.mean())


def added_evm(x, y):
    return float(np.sqrt(np.sum(np.abs(y - x) ** 2) / np.sum(np.abs(x) ** 2)))


def out_of_band_db(x, y, edge=INSTANTANEOUS_BANDWIDTH / 2):
    """Power of y - x beyond +-edge, relative to the power of x, in dB."""
    frequency, added = sps.welch(y - x, fs=SAMPLE_RATE, nperseg=1024, return_onesided=False)
    _, wanted = sps.welch(x, fs=SAMPLE_RATE, nperseg=1024, return_onesided=False)
    outside = np.abs(frequency) > edge
    return 10 * np.log10(added[outside].sum() / wanted.sum())
