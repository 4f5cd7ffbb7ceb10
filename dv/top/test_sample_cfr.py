import cocotb
import numpy as np

from model.build import LAT_TOTAL
from model.cfr import cfr_stage
from model.control import chan_addr
from tb_sample import (
    TAIL,
    Stimulus,
    assert_latency,
    check_channels,
    configure_cfr,
    counters,
    prepared,
)
from tb_cover_sample import cover_disabled, cover_window_code, covered
from tb_ofdm import CORESET_PRBS, added_evm, band_pulse, nr_downlink, out_of_band_db, papr_db, to_fixed
from tb_stimulus import gaussian_iq, multicarrier_qam, sinc_pulse

SEED = 4242
DISABLED = 0x8000
FULL_SCALE = 32768


def background(rng, stim, rms=1500):
    for channel in range(stim.channels):
        stim.valid[: stim.cycles - TAIL, channel] = 1
        stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, stim.cycles, rms)


def place(stim, cycle, amplitude, phase):
    stim.i[cycle, :] = int(round(amplitude * np.cos(phase)))
    stim.q[cycle, :] = int(round(amplitude * np.sin(phase)))


async def run_checked(dut, bench, models, stim):
    rec = await bench.run(stim)
    assert check_channels(models, stim, rec, dut._log) == 0
    return rec


# ISOLATED PEAKS
@cocotb.test()
async def cfr_isolated_peaks(dut):
    """A lone peak leaves stage 1 at the threshold when the pulse is the unit impulse.

    Stage 1 keeps its identity pulse (never written) and stage 2 is disabled, so the magnitude of
    each peak can be checked against T directly, without the model.
    """
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED)
    threshold = 16000
    for channel in range(bench.channels):
        await configure_cfr(bench, models, channel, (threshold, DISABLED), (4, 4))

    n = 3000
    stim = Stimulus(n, bench.channels)
    background(rng, stim)
    peaks = list(range(100, n - TAIL - 100, 97))
    amplitudes = rng.uniform(threshold + 50, 32767, len(peaks))
    amplitudes[:3] = (threshold + 1, 32767, 46340)  # just above, full scale, beyond full scale
    for cycle, amplitude in zip(peaks, amplitudes):
        place(stim, cycle, min(amplitude, 46340), rng.uniform(0, 2 * np.pi))
    stim.i[peaks[2], :] = -32768
    stim.q[peaks[2], :] = -32768
    rec = await run_checked(dut, bench, models, stim)

    for channel in range(bench.channels):
        for cycle in peaks:
            x = complex(stim.i[cycle, channel], stim.q[cycle, channel])
            y = complex(rec.i[cycle + LAT_TOTAL, channel], rec.q[cycle + LAT_TOTAL, channel])
            assert abs(abs(y) - threshold) <= 3, f"peak at {cycle}: |y| = {abs(y):.1f}"
            assert abs(np.angle(y / x)) < 1e-3 * 4
        others = np.setdiff1d(np.arange(n - TAIL), peaks)
        same = (rec.i[others + LAT_TOTAL, channel] == stim.i[others, channel]) & (
            rec.q[others + LAT_TOTAL, channel] == stim.q[others, channel])
        assert same.all(), "samples without a peak changed"


# CLUSTERS BEYOND FOUR GENERATORS
@cocotb.test()
async def cfr_clustered_peaks(dut):
    """Six peaks within one pulse length: four take generators, two are skipped in stage 1 and
    treated by stage 2, and the skipped count says so."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED + 1)
    pulse = sinc_pulse(0.1)
    for channel in range(bench.channels):
        await configure_cfr(bench, models, channel, (15000, 15000), (3, 3), (pulse, pulse))

    n = 2500
    stim = Stimulus(n, bench.channels)
    background(rng, stim)
    clusters = [(200, 10, 6), (600, 9, 8), (1000, 62, 5), (1400, 63, 5), (1800, 4, 9)]
    for start, spacing, count in clusters:
        for k in range(count):
            place(stim, start + k * spacing, rng.uniform(20000, 30000), rng.uniform(0, 2 * np.pi))
    rec = await run_checked(dut, bench, models, stim)

    _, skipped = counters(dut, bench.channels)
    for channel, model in enumerate(models):
        dut._log.info("ch%d: skipped %d, model %d", channel, skipped[channel], model.last.skipped)
        assert model.last.skipped > 0
        assert skipped[channel] == model.last.skipped


# WINDOW EDGES
@cocotb.test()
async def cfr_window_edges(dut):
    """Neighbours exactly W and W + 1 away, equal maxima, and the half-window codes 0 and 9 to 15."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED + 2)
    pulse = sinc_pulse(0.15)
    for window in (1, 4, 8, 0, 15, 9):
        cover_window_code(window)
        for channel in range(bench.channels):
            await configure_cfr(bench, models, channel, (12000, 14000), (window, max(window - 1, 0)),
                                (pulse, None))
        reach = min(max(window, 1), 8)
        n = 2400
        stim = Stimulus(n, bench.channels)
        background(rng, stim, rms=800)
        base = 100
        for gap in (reach - 1, reach, reach + 1, reach + 2):
            if gap < 1:
                continue
            # a larger peak gap samples after a smaller one, then the mirror case
            place(stim, base, 20000, 0.3)
            place(stim, base + gap, 22000, 1.1)
            place(stim, base + 150, 22000, 2.0)
            place(stim, base + 150 + gap, 20000, -0.4)
            # equal maxima gap apart
            place(stim, base + 300, 21000, 0.0)
            place(stim, base + 300 + gap, 21000, 0.0)
            base += 450
        # a peak on the first and on the last sample of the run
        place(stim, 0, 25000, 0.5)
        place(stim, n - TAIL - 1, 25000, 0.5)
        await run_checked(dut, bench, models, stim)
    assert covered("sample.cfr.window_code")


# DISABLED STAGES
@cocotb.test()
async def cfr_disabled_stages(dut):
    """A threshold at or above full scale disables a stage, so the other works alone or not at all."""
    bench, models = await prepared(dut)
    rng = np.random.default_rng(SEED + 3)
    pulse = sinc_pulse(0.1)
    settings = [
        ((DISABLED, DISABLED), "both disabled"),
        ((0xFFFF, 0x8001), "both above full scale"),
        ((14000, DISABLED), "stage 2 disabled"),
        ((DISABLED, 14000), "stage 1 disabled"),
    ]
    for thresholds, name in settings:
        for threshold in thresholds:
            if threshold >= DISABLED:
                cover_disabled(threshold)
        for channel in range(bench.channels):
            await configure_cfr(bench, models, channel, thresholds, (4, 4), (pulse, pulse))
        n = 1500
        stim = Stimulus(n, bench.channels)
        for channel in range(bench.channels):
            stim.valid[: n - TAIL, channel] = 1
            stim.i[:, channel], stim.q[:, channel] = gaussian_iq(rng, n, 9000)
        dut._log.info("%s", name)
        rec = await run_checked(dut, bench, models, stim)
        if thresholds[0] >= DISABLED and thresholds[1] >= DISABLED:
            out = slice(LAT_TOTAL, n - TAIL + LAT_TOTAL)
            assert np.array_equal(rec.i[out], stim.i[: n - TAIL])
            assert np.array_equal(rec.q[out], stim.q[: n - TAIL])
    assert covered("sample.cfr.disabled")


# CREST-FACTOR TARGET
PAPR_SAMPLES = 16384
PAPR_TARGET_DB = 8.0
EVM_LIMIT = 0.025
NR_PAPR_MIN_DB = 10.0
PAPR_STAGE_DB = (7.7, 7.8)
QAM_RMS = FULL_SCALE * 10 ** (-12 / 20)
QAM_CUTOFF = 0.12
NR_RMS = FULL_SCALE * 10 ** (-15 / 20)
NR_SEEDS = 4
FULL_LOAD_RUNS = 4


def nr_input(coreset_prbs, seeds=None):
    """NR downlink of channel c from seed seeds[c], or from seed c mod NR_SEEDS."""

    def make(channel):
        seed = channel % NR_SEEDS if seeds is None else seeds[channel]
        rng = np.random.default_rng(seed)
        return to_fixed(nr_downlink(rng, PAPR_SAMPLES, NR_RMS, coreset_prbs=coreset_prbs))

    return make


def qam_input(channel):
    z = multicarrier_qam(np.random.default_rng(0), PAPR_SAMPLES, carriers=16, spacing=0.012,
                         symbol_rate=1 / 96, rolloff=0.22, rms=QAM_RMS)
    return np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64)


async def papr_run(dut, bench, models, make_input, pulse, papr_in_min=None, label="", fixed_thresholds=None):
    """Both stages on every channel, set up over APB from the rms of that channel's input, or with
    fixed_thresholds on every channel; returns the errors and the (PAPR in, PAPR out, added EVM) of
    every channel."""
    inputs = [make_input(channel) for channel in range(bench.channels)]
    settings = []
    for channel, (x_i, x_q) in enumerate(inputs):
        rms = np.sqrt(np.mean(x_i**2 + x_q**2))
        thresholds = fixed_thresholds or tuple(int(rms * 10 ** (db / 20)) for db in PAPR_STAGE_DB)
        settings.append(thresholds)
        await configure_cfr(bench, models, channel, thresholds, (4, 4), (pulse, pulse))

    n = PAPR_SAMPLES + TAIL
    stim = Stimulus(n, bench.channels)
    stim.valid[:PAPR_SAMPLES, :] = 1
    for channel, (x_i, x_q) in enumerate(inputs):
        stim.i[:PAPR_SAMPLES, channel] = x_i
        stim.q[:PAPR_SAMPLES, channel] = x_q
    rec = await run_checked(dut, bench, models, stim)
    assert_latency(stim, rec, dut._log)

    errors = []
    figures = []
    out = slice(LAT_TOTAL, LAT_TOTAL + PAPR_SAMPLES)
    valid = np.ones(PAPR_SAMPLES, dtype=np.int64)
    for channel, (x_i, x_q) in enumerate(inputs):
        x = x_i + 1j * x_q
        y = rec.i[out, channel] + 1j * rec.q[out, channel]
        first_i, first_q, _ = cfr_stage(x_i, x_q, valid, np.full(PAPR_SAMPLES, settings[channel][0]),
                                        np.full(PAPR_SAMPLES, 4), pulse)

        # CFR_SKIPPED counts from reset, so the model's counts of earlier runs add up
        model = models[channel]
        model.skipped_total = getattr(model, "skipped_total", 0) + model.last.skipped
        word = await bench.apb().read(chan_addr(channel, "CFR_SKIPPED"))
        skipped = int.from_bytes(word, "little")

        papr_in, papr_out, evm = papr_db(x), papr_db(y), added_evm(x, y)
        figures.append((papr_in, papr_out, evm))
        dut._log.info("%sch%d: thresholds %s, PAPR in %.2f dB, after stage 1 (model) %.2f dB, out %.2f dB, "
                      "added EVM %.2f %%, added power beyond 37.5 MHz %.1f dBc, CFR_SKIPPED %d (model %d)",
                      label, channel, settings[channel], papr_in, papr_db(first_i + 1j * first_q), papr_out,
                      100 * evm, out_of_band_db(x, y), skipped, model.skipped_total)
        if papr_in_min is not None and papr_in < papr_in_min:
            errors.append(f"{label}ch{channel}: input PAPR {papr_in:.2f} dB, below {papr_in_min} dB")
        if papr_out > PAPR_TARGET_DB:
            errors.append(f"{label}ch{channel}: PAPR {papr_out:.2f} dB")
        if evm > EVM_LIMIT:
            errors.append(f"{label}ch{channel}: added EVM {100 * evm:.2f} %")
        if skipped != model.skipped_total:
            errors.append(f"{label}ch{channel}: CFR_SKIPPED {skipped}, model {model.skipped_total}")
    return errors, figures


async def papr_case(dut, make_input, pulse, papr_in_min=None):
    bench, models = await prepared(dut)
    errors, _ = await papr_run(dut, bench, models, make_input, pulse, papr_in_min)
    assert not errors, "; ".join(errors)


@cocotb.test()
async def cfr_papr_target(dut):
    """Stress case beyond the requirement: NR downlink from a slot start, PAPR at least 10 dB in, to
    8.0 dB with at most 2.5 % added EVM."""
    await papr_case(dut, nr_input(CORESET_PRBS), band_pulse(), NR_PAPR_MIN_DB)


@cocotb.test()
async def cfr_papr_nr_full_load(dut):
    """The crest-factor requirement: fully loaded NR carriers, a new seed on every channel in every run."""
    bench, models = await prepared(dut)
    errors = []
    table = []
    for run in range(FULL_LOAD_RUNS):
        seeds = [bench.channels * run + channel for channel in range(bench.channels)]
        found, figures = await papr_run(dut, bench, models, nr_input(None, seeds), band_pulse(),
                                        label=f"run {run} ")
        errors += found
        table += [(channel, seed, *figure) for channel, (seed, figure) in enumerate(zip(seeds, figures))]
    for channel, seed, papr_in, papr_out, evm in sorted(table):
        dut._log.info("ch%d seed %d: PAPR in %.2f dB, out %.2f dB, added EVM %.2f %%", channel, seed, papr_in,
                      papr_out, 100 * evm)
    assert not errors, "; ".join(errors)


@cocotb.test()
async def cfr_papr_qam_carriers(dut):
    """Sixteen raised-cosine 16-QAM carriers, the same signal on every channel."""
    await papr_case(dut, qam_input, sinc_pulse(QAM_CUTOFF))
