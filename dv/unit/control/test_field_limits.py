import cocotb

from test_control import ALIGN_CORR_LEN, BUILD, CH_CFR_WINDOW, CH_PULSE_ADDR, bench, chan

# Range of each clamped field as the register map gives it
WINDOW_MIN, WINDOW_MAX = 1, 8
CORR_LEN_MIN = 64
TAP_LAST = 62


def longest_capture(build_word):
    """3956 samples in a build with cross terms (BUILD[22:20]), 3960 without."""
    return 3956 if build_word >> 20 & 7 else 3960


def clamp(value, low, high):
    return min(max(value, low), high)


@cocotb.test()
async def test_clamped_fields(dut):
    """Every clamped field at and beyond both ends of its range, on every channel."""
    env = await bench(dut)
    errors = []

    # CFR_WINDOW, both stages
    for stage_1 in (0, 1, 7, 8, 9, 15):
        for stage_2 in (0, 8, 9, 15):
            for c in range(env.channels):
                await env.write(chan(c, CH_CFR_WINDOW), stage_2 << 8 | stage_1)
                seen = await env.read(chan(c, CH_CFR_WINDOW))
                expected = clamp(stage_2, WINDOW_MIN, WINDOW_MAX) << 8 | clamp(stage_1, WINDOW_MIN, WINDOW_MAX)
                if seen != expected:
                    errors.append(f"ch{c} CFR_WINDOW {stage_2 << 8 | stage_1:#06x} reads {seen:#06x}, "
                                  f"expected {expected:#06x}")

    # ALIGN_CORR_LEN over its 13-bit field
    longest = longest_capture(await env.read(BUILD))
    for value in (0, 1, CORR_LEN_MIN - 1, CORR_LEN_MIN, 1000, longest, longest + 1, 3960, 4095, 8191):
        await env.write(ALIGN_CORR_LEN, value)
        seen = await env.read(ALIGN_CORR_LEN)
        if seen != clamp(value, CORR_LEN_MIN, longest):
            errors.append(f"ALIGN_CORR_LEN {value} reads {seen}")

    # PULSE_ADDR tap 63 becomes 0, the stage bit is kept
    for c in range(env.channels):
        for stage in (0, 1):
            for tap in (0, TAP_LAST, TAP_LAST + 1):
                await env.write(chan(c, CH_PULSE_ADDR), stage << 8 | tap)
                seen = await env.read(chan(c, CH_PULSE_ADDR))
                expected = stage << 8 | (tap if tap <= TAP_LAST else 0)
                if seen != expected:
                    errors.append(f"ch{c} PULSE_ADDR {stage << 8 | tap:#05x} reads {seen:#05x}, "
                                  f"expected {expected:#05x}")
    assert not errors, "; ".join(errors[:8])
