"""hdp_cap of a wide-capable four-channel build against the capture model, narrow and wide."""

import cocotb

import cap_model
from cap_bench import WINDOW_OBS, CapBench

ALL_TDD = 0xF


def expect(bench, job):
    return cap_model.capture(bench.log, job.accept, job.channel, job.length, job.trig_tdd,
                             bench.delay[job.channel], bench.settle[job.channel], job.switched,
                             bench.wait_timeout, wide_switch=job.wide_switch)


def check_outcome(job, model, label):
    assert (job.done, job.status) == (model.done, model.status), (
        f"{label}: done in cycle {job.done} with status {job.status}, model {model.done} with "
        f"{model.status}")


async def check_capture(bench, job, label, window_words=0):
    """Outcome against the model, every word through the read port, some through the window."""
    # A job that ended early leaves the model short of inputs, so let the log grow first.
    for _ in range(100):
        try:
            model = expect(bench, job)
            break
        except cap_model.ShortLog:
            await bench.idle(64)
    else:
        raise AssertionError(f"{label}: the model needs inputs far beyond the completion")
    check_outcome(job, model, label)
    # A capture that ends while the receiver settles turns the receiver off.
    settling = model.settle_end is not None and model.done <= model.settle_end + 1
    if model.status != cap_model.OK and settling:
        bench.switch.enabled = 0
        for cycle in range(model.done, len(bench.expected_position)):
            sel, _, wide = bench.expected_position[cycle]
            bench.expected_position[cycle] = (sel, 0, wide)
    if model.status != cap_model.OK:
        return model
    words = len(model.ref)
    data = await bench.read_port([(a, a) for a in range(words)])
    for a, (ref, obs) in enumerate(data):
        assert ref == model.ref[a], f"{label}: ref[{a}] {ref:#010x}, model {model.ref[a]:#010x}"
        assert obs == model.obs[a], f"{label}: obs[{a}] {obs:#010x}, model {model.obs[a]:#010x}"
    if window_words:
        picks = sorted(bench.rng.sample(range(words), window_words))
        answers = await bench.read_window(picks + [WINDOW_OBS + a for a in picks])
        for k, (err, value) in enumerate(answers):
            a = picks[k % len(picks)]
            want = model.ref[a] if k < len(picks) else model.obs[a]
            assert not err and value == want, f"{label}: window word {a} gives {value:#010x}"
    return model


def check_positions(bench, label):
    for cycle, (seen, want) in enumerate(zip(bench.seen, bench.expected_position)):
        assert seen == want, (f"{label}: cycle {cycle} has (orx_sel, orx_en, orx_wide) {seen}, "
                              f"model {want}")


async def go_wide(bench, pairs):
    bench.set_wide(pairs)
    await bench.idle(3)


@cocotb.test()
async def test_narrow_capture(dut):
    """Narrow captures of a wide-capable build: low half only, one sample per cycle."""
    bench = CapBench(dut, seed=11)
    await bench.start(delay=[0, 5, 0, 0], settle=[0, 7, 0, 9])
    trigger = bench.cycle + 40
    bench.tdd = lambda cycle: ALL_TDD if cycle >= trigger else ALL_TDD & ~0x2
    job = await bench.capture(1, 64, trig_tdd=True)
    await check_capture(bench, job, "channel 1, tdd trigger", window_words=24)
    bench.tdd = lambda cycle: ALL_TDD
    job = await bench.capture(3, 66)
    await check_capture(bench, job, "channel 3, now", window_words=24)
    assert all(wide == 0 for _, _, wide in bench.seen), "orx_wide rose for a narrow capture"
    check_positions(bench, "narrow")


@cocotb.test()
async def test_wide_even_delay(dut):
    """Wide captures whose observation window starts on a beat."""
    bench = CapBench(dut, seed=12)
    await bench.start(settle=5)
    await go_wide(bench, 0b01)
    for delay in (0, 2, 6, 40):
        bench.configure(delay=delay)
        job = await bench.capture(0, 64)
        await check_capture(bench, job, f"pair 0, loop delay {delay}", window_words=16)
    trigger = bench.cycle + 30
    bench.tdd = lambda cycle: ALL_TDD if cycle >= trigger else ALL_TDD & ~0x1
    job = await bench.capture(0, 100, trig_tdd=True)
    await check_capture(bench, job, "pair 0, tdd trigger", window_words=16)
    check_positions(bench, "wide, even delay")


@cocotb.test()
async def test_wide_odd_delay(dut):
    """Wide captures whose observation window starts in the high half of a beat."""
    bench = CapBench(dut, seed=13)
    await bench.start(settle=3)
    await go_wide(bench, 0b11)
    for channel, delay in ((0, 1), (2, 3), (0, 9), (2, 41)):
        bench.configure(delay=delay)
        job = await bench.capture(channel, 64)
        await check_capture(bench, job, f"channel {channel}, loop delay {delay}", window_words=16)
    check_positions(bench, "wide, odd delay")


@cocotb.test()
async def test_wide_longest_capture(dut):
    """The longest wide capture fills all 4,096 words, with an odd and with an even delay."""
    bench = CapBench(dut, seed=14)
    await bench.start(settle=2)
    await go_wide(bench, 0b10)
    for delay in (3, 4):
        bench.configure(delay=delay)
        job = await bench.capture(2, 3956)
        model = await check_capture(bench, job, f"channel 2, 3956 samples, delay {delay}")
        assert len(model.ref) == 4096


@cocotb.test()
async def test_wide_aborts(dut):
    """Window faults of a wide capture on the beats that hold its first and last samples."""
    bench = CapBench(dut, seed=15)
    await bench.start(delay=3, settle=4)
    await go_wide(bench, 0b01)
    words = 64 + cap_model.capture_margin(True)

    # The tdd trigger puts the window start c0 at a cycle of our choice. With loop delay 3 the
    # observation starts in the high half of beat c0 + 1 and ends in the low half of c0 + 1 + W/2.
    cases = [
        ("foreign tag on the first beat", "tag", 1, cap_model.CAPTURE_ABORT),
        ("foreign tag one beat before", "tag", 0, cap_model.OK),
        ("gap on the last beat", "gap", 1 + words // 2, cap_model.CAPTURE_ABORT),
        ("gap one beat after", "gap", 2 + words // 2, cap_model.OK),
        ("TDD low on the last reference beat", "tdd", words // 2 - 1, cap_model.CAPTURE_ABORT),
        ("TDD low on the odd lane only", "tdd_odd", 5, cap_model.OK),
        ("power limit of channel 0", "plim", 30, cap_model.CAPTURE_ABORT),
    ]
    for label, kind, offset, status in cases:
        start = bench.cycle + 20
        fault = start + offset
        bench.tdd = (lambda cycle, start=start, fault=fault, kind=kind:
                     ALL_TDD & ~0x1 if cycle < start or (kind == "tdd" and cycle == fault)
                     else ALL_TDD & ~0x2 if kind == "tdd_odd" and cycle == fault else ALL_TDD)
        bench.tdest = ((lambda cycle, sel, fault=fault: sel ^ 2 if cycle == fault else sel)
                       if kind == "tag" else None)
        bench.tvalid = ((lambda cycle, fault=fault: int(cycle != fault)) if kind == "gap" else None)
        bench.plim = ((lambda cycle, fault=fault: int(cycle == fault)) if kind == "plim"
                      else lambda cycle: 0)
        job = await bench.capture(0, 64, trig_tdd=True)
        model = await check_capture(bench, job, label)
        assert model.status == status, f"{label}: the model gives {model.status}, not {status}"
        assert int(dut.buf_valid.value) == (status == cap_model.OK), f"{label}: buffer validity"
    bench.tdest = None
    bench.tvalid = None


@cocotb.test()
async def test_trip_while_settling(dut):
    """A trip while a wide switch settles turns the receiver off, and the next capture settles."""
    bench = CapBench(dut, seed=18)
    await bench.start(delay=1, settle=30)
    await go_wide(bench, 0b01)
    trip = bench.cycle + 12
    bench.plim = lambda cycle: int(cycle == trip)
    job = await bench.capture(0, 64)
    model = await check_capture(bench, job, "trip while settling")
    assert job.switched and model.status == cap_model.CAPTURE_ABORT
    assert model.done <= model.settle_end + 1
    assert bench.seen[job.done] == (0, 0, 1), f"position after the trip {bench.seen[job.done]}"
    bench.plim = lambda cycle: 0
    job = await bench.capture(0, 64)
    assert job.switched, "the capture after the trip did not switch"
    await check_capture(bench, job, "capture after the trip", window_words=8)
    check_positions(bench, "trip while settling")


@cocotb.test()
async def test_switch_rule(dut):
    """Switch on a change of channel, of rate, or after a mode change of the selected pair."""
    bench = CapBench(dut, seed=16)
    await bench.start(delay=[2, 0, 1, 0], settle=[11, 13, 17, 19])
    # (label, mode change, channel, switched, with the low cycle of a wide switch)
    steps = [
        ("narrow channel 2", None, 2, True, False),
        ("narrow channel 2 again", None, 2, False, False),
        ("pair 0 wide, channel 0", 0b01, 0, True, True),
        ("channel 0 again", None, 0, False, False),
        ("pair 1 changes, channel 0", 0b10, 0, False, False),
        ("channel 2, now wide", None, 2, True, True),
        ("pair 1 back to narrow, channel 2", 0b10, 2, True, True),
        ("pair 1 wide and back, channel 2", 0b10, 2, True, True),
        ("channel 2 again", None, 2, False, False),
        ("narrow channel 3", None, 3, True, False),
    ]
    for label, change, channel, switched, wide_switch in steps:
        if change is not None:
            await go_wide(bench, change)
            if label.startswith("pair 1 wide and back"):
                await go_wide(bench, change)
        job = await bench.capture(channel, 64)
        assert (job.switched, job.wide_switch) == (switched, wide_switch), (
            f"{label}: the model switches {job.switched}, wide {job.wide_switch}")
        await check_capture(bench, job, label, window_words=8)
        accept = job.accept
        wide = bench.wide >> channel & 1
        if wide_switch:
            seen = bench.seen[accept + 1:accept + 3]
            assert seen == [(channel, 0, wide), (channel, 1, wide)], f"{label}: positions {seen}"
        elif switched:
            assert bench.seen[accept + 1] == (channel, 1, wide), (
                f"{label}: position {bench.seen[accept + 1]}")
        else:
            assert bench.seen[accept + 1] == bench.seen[accept], f"{label}: the receiver moved"
    check_positions(bench, "switch rule")


@cocotb.test()
async def test_read_any_index(dut):
    """The read port and the window read single samples at any index of a wide capture."""
    bench = CapBench(dut, seed=17)
    await bench.start(delay=7, settle=1)
    await go_wide(bench, 0b01)
    job = await bench.capture(0, 200)
    model = await check_capture(bench, job, "pair 0, loop delay 7")
    words = len(model.ref)
    picks = [(bench.rng.randrange(words), bench.rng.randrange(words)) for _ in range(300)]
    data = await bench.read_port(picks)
    for (ref_at, obs_at), (ref, obs) in zip(picks, data):
        assert ref == model.ref[ref_at], f"ref[{ref_at}] {ref:#010x}"
        assert obs == model.obs[obs_at], f"obs[{obs_at}] {obs:#010x}"
    picks = [bench.rng.randrange(words) for _ in range(40)]
    answers = await bench.read_window(picks + [WINDOW_OBS + a for a in picks])
    for k, (err, value) in enumerate(answers):
        a = picks[k % len(picks)]
        want = model.ref[a] if k < len(picks) else model.obs[a]
        assert not err and value == want, f"window word {a} gives {value:#010x}"
