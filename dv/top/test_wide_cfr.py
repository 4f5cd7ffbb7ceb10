import cocotb
import numpy as np

from model.cfr import cfr_stage
from tb_stimulus import gaussian_iq, multicarrier_qam, sinc_pulse
from tb_wide_cfr import (
    DISABLED,
    FULL_SCALE,
    background,
    configure_narrow,
    configure_wide,
    identity_with_centre,
    place,
    run_wide,
    sequence_of,
    set_sequence,
    skipped_errors,
    wide_prepared,
    wide_stimulus,
)

SEED = 5151
PAIRS = (0, 1)


def stage_one(stim, pair, threshold, window, pulse):
    """Stage 1 of the model alone on a pair's combined sequence: output I, Q and skipped peaks."""
    s_i, s_q, valid = sequence_of(stim, pair)
    n = len(s_i)
    return cfr_stage(s_i, s_q, valid, np.full(n, threshold), np.full(n, window), pulse)


# PEAKS AT EVEN AND ODD SAMPLES, W = 1 TO 8
def window_stimulus(bench, pairs, rng, window, beats=1900):
    stim = wide_stimulus(bench, beats)
    for pair in pairs:
        background(rng, stim, pair, rms=800)
        base = 100 + pair
        for parity in range(2):
            for distance in range(max(window - 1, 1), window + 3):
                start = base + parity
                # a larger peak after a smaller one, then the mirror case
                place(stim, pair, start, 20000, 0.3)
                place(stim, pair, start + distance, 22000, 1.1)
                place(stim, pair, start + 150, 22000, 2.0)
                place(stim, pair, start + 150 + distance, 20000, -0.4)
                # equal maxima, and adjacent equal maxima on the two lanes of one beat
                place(stim, pair, start + 300, 21000, 0.0)
                place(stim, pair, start + 300 + distance, 21000, 0.0)
                place(stim, pair, start + 380, 21000, 0.7)
                place(stim, pair, start + 381, 21000, 0.7)
                base += 450
        # peaks on the first and the last sample of the run
        place(stim, pair, 0, 25000, 0.5)
        place(stim, pair, 2 * beats - 1, 25000, 0.5)
    return stim


@cocotb.test()
async def wide_cfr_windows_across_lanes(dut):
    """Peaks at even and odd samples with neighbours W - 1 to W + 2 samples away on either lane, equal
    maxima across lanes, and pulses that span both lanes, for every half-window of both stages."""
    bench, _, wide = await wide_prepared(dut, PAIRS)
    rng = np.random.default_rng(SEED)
    pulses = (sinc_pulse(0.15), sinc_pulse(0.12))
    failures = 0
    for window in range(1, 9):
        windows = (window, 9 - window)
        for transmitter in wide.values():
            await configure_wide(bench, transmitter, (12000, 14000), windows, pulses if window == 1 else (None, None))

        stim = window_stimulus(bench, wide, rng, window)
        _, found = await run_wide(dut, bench, wide, stim, label=f"W = {windows}: ")
        failures += found
    errors = await skipped_errors(bench, wide)
    assert failures == 0, f"{failures} lane samples differ from the model"
    assert not errors, "; ".join(errors)


# FOUR OVERLAPPING PULSES, SKIPPED PEAKS AND THE FREE RULE
CLUSTERS = (
    ((0, 5, 11, 17, 62), 1),  # the fifth peak comes while all four are busy
    ((0, 5, 11, 17, 63), 0),  # generator 0 is free again for peak q + 63
    ((0, 4, 8, 12, 16, 20), 2),
    ((0, 7, 14, 62, 63 + 7, 63 + 14), 0),
    ((0, 3, 6, 9, 63, 66), 0),
    ((0, 3, 6, 9, 62, 65), 1),
)


def cluster_stimulus(bench, pairs, rng, beats=1400):
    """Clusters from even and odd first peaks; returns the stimulus and the stage-1 skips it is made for."""
    stim = wide_stimulus(bench, beats)
    designed = {}
    for pair in pairs:
        background(rng, stim, pair)
        start = 120 + pair
        designed[pair] = 0
        for first in (0, 1):
            for offsets, skips in CLUSTERS:
                for offset in offsets:
                    place(stim, pair, start + first + offset, rng.uniform(22000, 30000), rng.uniform(0, 2 * np.pi))
                designed[pair] += skips
                start += 200
        assert 2 * beats > start
    return stim, designed


@cocotb.test()
async def wide_cfr_overlapping_pulses(dut):
    """Four pulses in flight at once over both lanes, peaks skipped while every generator pair is busy,
    and peaks 62 and 63 samples after a taken one, from even and odd first peaks."""
    bench, _, wide = await wide_prepared(dut, PAIRS)
    rng = np.random.default_rng(SEED + 1)
    pulse = sinc_pulse(0.13)
    threshold = 15000
    for transmitter in wide.values():
        await configure_wide(bench, transmitter, (threshold, threshold), (2, 2), (pulse, pulse))

    stim, designed = cluster_stimulus(bench, wide, rng)
    for pair in wide:
        _, _, skipped = stage_one(stim, pair, threshold, 2, pulse)
        assert skipped == designed[pair], f"pair {pair}: the stimulus gives {skipped} skipped peaks in stage 1"

    _, failures = await run_wide(dut, bench, wide, stim)
    for transmitter in wide.values():
        dut._log.info("pair %d: model skipped %d peaks", transmitter.pair, transmitter.skipped_total)
    errors = await skipped_errors(bench, wide)
    assert failures == 0, f"{failures} lane samples differ from the model"
    assert not errors, "; ".join(errors)


# SUCCESSIVE PEAKS IN ONE LANE, BOTH STAGES
# Amplitudes in full scale, each pattern from sample 0 of its own stretch. The pulse of both stages has
# its centre tap at one half and no other tap, so stage 1 leaves every peak above the threshold and
# stage 2 finds the same peaks.
PATTERNS = (
    ((0.9, 0.5, 0.8, 0.3, 0.7, 0.2), (0, 2, 4)),
    ((0.9, 0.3, 0.4, 0.85, 0.3, 0.4, 0.8, 0.3, 0.4, 0.75, 0.2), (0, 3, 6, 9)),
    ((0.9, 0.5, 0.88, 0.5, 0.86, 0.5, 0.84, 0.5, 0.82, 0.5, 0.8, 0.5, 0.78, 0.2), (0, 2, 4, 6, 8, 10, 12)),
    ((0.9, 0.2, 0.85, 0.2, 0.3, 0.8, 0.2, 0.75, 0.2), (0, 2, 5, 7)),
)
HALF = 16384


def successive_stimulus(bench, pairs, rng, beats=1800):
    """Every pattern from an even and an odd sample, four times; returns the stimulus and the peak samples."""
    stim = wide_stimulus(bench, beats)
    peaks = {}
    for pair in pairs:
        background(rng, stim, pair, rms=300)
        peaks[pair] = []
        start = 100
        for _ in range(4):
            for first in (pair % 2, 1 - pair % 2):
                for amplitudes, positions in PATTERNS:
                    for k, amplitude in enumerate(amplitudes):
                        place(stim, pair, start + first + k, amplitude * FULL_SCALE, rng.uniform(0, 2 * np.pi))
                    peaks[pair] += [start + first + k for k in positions]
                    start += 100
        assert 2 * beats > start
    return stim, peaks


@cocotb.test()
async def wide_cfr_successive_even_peaks(dut):
    """Peaks on three and more successive even (or odd) samples, one per beat in one lane, and on
    alternating lanes, in both stages at once, with threshold one half and W = 1."""
    bench, _, wide = await wide_prepared(dut, PAIRS)
    rng = np.random.default_rng(SEED + 2)
    pulse = identity_with_centre(0.5)
    for transmitter in wide.values():
        await configure_wide(bench, transmitter, (HALF, HALF), (1, 1), (pulse, pulse))

    stim, peaks = successive_stimulus(bench, wide, rng)

    # Stage 2 must see the same peaks, or the case would test stage 1 alone
    for pair in wide:
        y_i, y_q, _ = stage_one(stim, pair, HALF, 1, pulse)
        p = y_i * y_i + y_q * y_q
        at = np.array(peaks[pair])
        assert (p[at] > HALF * HALF).all() and (p[at] > p[at - 1]).all() and (p[at] >= p[at + 1]).all()

    _, failures = await run_wide(dut, bench, wide, stim)
    errors = await skipped_errors(bench, wide)
    assert failures == 0, f"{failures} lane samples differ from the model"
    assert not errors, "; ".join(errors)


# RANDOM MULTICARRIER TRAFFIC WITH GAP BEATS
def gap_beats(rng, beats, kind):
    if kind == 0:
        return (rng.random(beats) > 0.15).astype(np.int64)
    valid = np.ones(beats, dtype=np.int64)
    k = 0
    while k < beats:
        k += int(rng.integers(30, 300))
        valid[k:k + int(rng.integers(1, 40))] = 0
        k += 40
    return valid


TRAFFIC_RUNS = 3
TRAFFIC_BEATS = 3000
NARROW = (2, 3)


def traffic_settings(rng, run):
    """Level, thresholds, windows and pulses of one run; the last run keeps the pulses of the one before."""
    rms = FULL_SCALE * 10 ** (rng.uniform(-13, -10) / 20)
    thresholds = tuple(int(rms * 10 ** (rng.uniform(4.0, 7.0) / 20)) for _ in range(2))
    windows = tuple(int(w) for w in rng.integers(1, 9, 2))
    keep = run == TRAFFIC_RUNS - 1
    pulses = (None, None) if keep else (sinc_pulse(rng.uniform(0.1, 0.2)), sinc_pulse(rng.uniform(0.1, 0.2)))
    return rms, thresholds, windows, pulses


def traffic_stimulus(bench, rng, rms, run, beats=TRAFFIC_BEATS):
    stim = wide_stimulus(bench, beats)
    z = multicarrier_qam(rng, 2 * beats, carriers=12, spacing=0.02, symbol_rate=1 / 48, rolloff=0.2, rms=rms)
    s_i = np.clip(np.round(z.real), -32768, 32767).astype(np.int64)
    s_q = np.clip(np.round(z.imag), -32768, 32767).astype(np.int64)
    set_sequence(stim, 0, s_i, s_q, gap_beats(rng, beats, run % 2))
    for channel in NARROW:
        stim.valid[:beats, channel] = gap_beats(rng, beats, channel % 2)
        stim.i[:beats, channel], stim.q[:beats, channel] = gaussian_iq(rng, beats, 5000)
    return stim


@cocotb.test()
async def wide_cfr_random_traffic(dut):
    """Multicarrier QAM on pair 0 with random gap beats and random settings, beside narrow traffic on
    pair 1, every lane against its model."""
    bench, models, wide = await wide_prepared(dut, (0,))
    rng = np.random.default_rng(SEED + 3)
    failures = 0
    for run in range(TRAFFIC_RUNS):
        rms, thresholds, windows, pulses = traffic_settings(rng, run)
        dut._log.info("run %d: thresholds %s, windows %s", run, thresholds, windows)
        await configure_wide(bench, wide[0], thresholds, windows, pulses)
        for channel in NARROW:
            await configure_narrow(bench, models, channel, (15000, DISABLED if run == 1 else 16000), (4, 3),
                                   pulses if channel == 2 else (None, None))

        stim = traffic_stimulus(bench, rng, rms, run)
        _, found = await run_wide(dut, bench, wide, stim, models, NARROW, label=f"run {run}: ")
        failures += found
        dut._log.info("run %d: pair 0 skipped %d peaks in the model", run, wide[0].last.skipped)
    assert wide[0].skipped_total > 0, "no run skipped a peak"
    errors = await skipped_errors(bench, wide, models, NARROW)
    assert failures == 0, f"{failures} lane samples differ from the model"
    assert not errors, "; ".join(errors)
