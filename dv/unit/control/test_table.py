"""Table adaptation through the sequencer: LMS, table commits, verification and table convergence."""

import cocotb
from cocotb.triggers import ClockCycles

from test_control import (ALIGN_ENGINE, CAPTURE_ENGINE, CH_EP, JOBS, LAMBDA, LEASE_TIMEOUT, OPCODES,
                          SOLVE_ENGINE, STATES, VERIFY_FLOOR, VERIFY_MARGIN, WAIT_TIMEOUT, Ingress,
                          bench, chan, f32, f32_value, rise_limit)

CLEAR_STATUS = dict(state=0, round=0, converged=0, fault=0, poly=0, lut=0, armed=0, lease=0,
                    capture=0, aligned=0)


def lms_arg(mu=9, stage=1):
    return stage | mu << 8


async def converge(env, ch, tag=0x80):
    """Three polynomial rounds to a converged channel. The last VERIFY leaves an aligned capture."""
    engines = env.engines
    await env.run("CAPTURE", ch, tag, 1024, 0, expect="OK")
    await env.run("ALIGN", ch, tag + 1, 16, expect="OK")
    for fit, measured in [(0.5, 0.1), (0.1, 0.05), (0.05, 0.0501)]:
        engines.queue(SOLVE_ENGINE, ep=fit)
        await env.run("SOLVE", ch, tag + 2, LAMBDA, expect="OK")
        await env.run("COMMIT", ch, tag + 3, 0, expect="OK")
        engines.queue(SOLVE_ENGINE, ep=measured)
        await env.run("VERIFY", ch, tag + 4, expect="OK")
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"]) == (STATES["POLY"], 3, 1), s


async def lms(env, ch, tag, ep, expect="OK", mu=9, sweeps=4):
    env.engines.queue(SOLVE_ENGINE, ep=ep)
    await env.run("LMS", ch, tag, lms_arg(mu), sweeps, expect=expect)
    job = env.engines.jobs[-1]
    assert (job["kind"], job["channel"], job["exponent"], job["sweeps"]) == (
        JOBS["LMS"], ch, mu, sweeps), job
    return job


async def verify(env, ch, tag, ep, expect="OK"):
    env.engines.queue(SOLVE_ENGINE, ep=ep)
    await env.run("VERIFY", ch, tag, expect=expect)
    job = env.engines.jobs[-1]
    assert job["kind"] == JOBS["EP"], job
    return job


@cocotb.test()
async def test_table_flow(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    ch = min(2, env.channels - 1)
    await converge(env, ch)

    # LMS on the last VERIFY capture stages a table candidate and ends the lease
    job = await lms(env, ch, 1, 0.0502)
    assert (job["len"], job["verify"], job["ep_prev_valid"]) == (1024, 0, 0), job
    s = await env.status(ch)
    assert (s["state"], s["lut"], s["poly"], s["lease"], s["capture"], s["aligned"]) == (
        STATES["POLY"], 1, 0, 0, 1, 1), s
    assert await env.read(chan(ch, CH_EP)) == f32(0.0502)

    # a second LMS on the same capture takes the lease again and replaces the candidate
    await lms(env, ch, 2, 0.0503, mu=31, sweeps=255)
    assert (await env.status(ch))["lut"] == 1

    # SOLVE is refused while the table candidate is staged, and the candidate stays
    await env.run("SOLVE", ch, 3, LAMBDA, expect="STATE")
    assert (await env.status(ch))["lut"] == 1

    # the first table commit, on the next TDD rise, moves POLY to TABLE and keeps the round
    await env.run("COMMIT", ch, 4, 2, expect="OK")
    assert ingress.arms[-1][1] == dict(at=2, sample=ingress.arms[-1][1]["sample"], lut=1, poly=0)
    assert ingress.tags[-1][0] == ch and Ingress.tdd_rise(ingress.tags[-1][1])
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"], s["lut"], s["armed"]) == (
        STATES["TABLE"], 3, 1, 0, 0), s
    await env.run("SOLVE", ch, 5, LAMBDA, expect="STATE")

    # VERIFY finds a rise and rolls the only table commit back, to POLY
    job = await verify(env, ch, 6, 0.1, expect="ROLLED_BACK")
    assert (job["verify"], job["ep_base"], job["ep_prev_valid"]) == (1, f32(0.0503), 0), job
    assert ingress.arms[-1][1] == dict(at=0, sample=ingress.arms[-1][1]["sample"], lut=1, poly=0)
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"], s["lut"], s["lease"]) == (
        STATES["POLY"], 3, 1, 0, 0), s
    await env.run("LMS", ch, 7, lms_arg(), 4, expect="STALE_CAPTURE")

    # table round one, committed at a sample and kept by VERIFY
    await env.run("CAPTURE", ch, 8, 700, 0, expect="OK")
    await env.run("ALIGN", ch, 9, 16, expect="OK")
    job = await lms(env, ch, 10, 0.05)
    assert (job["len"], job["verify"]) == (700, 0), job
    target = ingress.sample_index[ch] + 300
    await env.run("COMMIT", ch, 11, 1, target, expect="OK")
    assert ingress.arms[-1][1] == dict(at=1, sample=target, lut=1, poly=0)
    assert ingress.tags[-1] == (ch, target, 1)
    job = await verify(env, ch, 12, 0.03)
    assert (job["len"], job["verify"], job["ep_base"], job["ep_prev_valid"]) == (
        700, 1, f32(0.05), 0), job
    s = await env.status(ch)
    assert (s["state"], s["round"], s["lease"]) == (STATES["TABLE"], 3, 1), s

    # round two is close to round one: TABLE to TRACKING
    job = await lms(env, ch, 13, 0.0301)
    assert job["verify"] == 0, job
    await env.run("COMMIT", ch, 14, 0, expect="OK")
    job = await verify(env, ch, 15, 0.0305)
    assert (job["verify"], job["ep_base"], job["ep_prev_valid"], job["ep_prev"]) == (
        1, f32(0.0301), 1, f32(0.03)), job
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"]) == (STATES["TRACKING"], 3, 1), s
    await env.run("SOLVE", ch, 16, LAMBDA, expect="STATE")

    # round three is far from round two: back to TABLE
    await lms(env, ch, 17, 0.0306)
    await env.run("COMMIT", ch, 18, 0, expect="OK")
    job = await verify(env, ch, 19, 0.02)
    assert (job["ep_prev_valid"], job["ep_prev"]) == (1, f32(0.0305)), job
    assert (await env.status(ch))["state"] == STATES["TABLE"]

    # round four is measured by the next LMS, which tests it and stages round five
    await lms(env, ch, 20, 0.0201)
    await env.run("COMMIT", ch, 21, 0, expect="OK")
    await env.run("CAPTURE", ch, 22, 1024, 0, expect="OK")
    await env.run("ALIGN", ch, 23, 16, expect="OK")
    job = await lms(env, ch, 24, 0.0202)
    assert (job["verify"], job["ep_base"], job["ep_prev_valid"], job["ep_prev"]) == (
        1, f32(0.0201), 1, f32(0.02)), job
    s = await env.status(ch)
    assert (s["state"], s["lut"], s["lease"]) == (STATES["TRACKING"], 1, 0), s

    # an LMS that finds a rise rolls round five back, stays in TRACKING and stages nothing
    await env.run("COMMIT", ch, 25, 0, expect="OK")
    await env.run("CAPTURE", ch, 26, 1024, 0, expect="OK")
    await env.run("ALIGN", ch, 27, 16, expect="OK")
    arms = len(ingress.arms)
    job = await lms(env, ch, 28, 0.5, expect="ROLLED_BACK")
    assert (job["verify"], job["ep_base"]) == (1, f32(0.0202)), job
    assert len(ingress.arms) == arms + 1
    assert ingress.arms[-1][1] == dict(at=0, sample=ingress.arms[-1][1]["sample"], lut=1, poly=0)
    s = await env.status(ch)
    assert (s["state"], s["round"], s["lut"], s["lease"]) == (STATES["TRACKING"], 3, 0, 0), s
    assert await env.read(chan(ch, CH_EP)) == f32(0.5)

    # CLEAR in TRACKING returns to IDLE with nothing kept
    await env.run("CLEAR", ch, 29, expect="OK")
    assert ingress.clears[-1] == ch
    s = await env.status(ch)
    assert s == CLEAR_STATUS, s
    assert await env.read(chan(ch, CH_EP)) == 0
    await env.run("LMS", ch, 30, lms_arg(), 4, expect="NOT_CONVERGED")


@cocotb.test()
async def test_lms_refusals(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    n = env.channels
    ch = n - 1

    # range and channel checks come first, then NOT_CONVERGED before any buffer check
    if n < 8:
        await env.run("LMS", n, 1, lms_arg(), 4, expect="BAD_CHANNEL")
    await env.run("LMS", ch, 2, lms_arg(stage=0), 4, expect="BAD_COMMAND")
    await env.run("LMS", ch, 3, lms_arg(), 4, expect="NOT_CONVERGED")
    await env.stage_polynomial(ch)
    await env.run("COMMIT", ch, 4, 0, expect="OK")
    await env.run("LMS", ch, 5, lms_arg(), 4, expect="NOT_CONVERGED")
    await env.run("CLEAR", ch, 6, expect="OK")
    await converge(env, ch)

    # a staged polynomial candidate gives STATE, also without a capture, and stays staged
    engines.queue(SOLVE_ENGINE, ep=0.0502)
    await env.run("SOLVE", ch, 7, LAMBDA, expect="OK")
    await env.run("LMS", ch, 8, lms_arg(), 4, expect="STATE")
    engines.queue(CAPTURE_ENGINE, status="CAPTURE_ABORT")
    await env.run("CAPTURE", ch, 9, 256, 0, expect="CAPTURE_ABORT")
    await env.run("LMS", ch, 10, lms_arg(), 4, expect="STATE")
    assert (await env.status(ch))["poly"] == 1

    # the capture taken before a commit is stale, and a refused LMS verifies nothing
    await env.run("CAPTURE", ch, 11, 256, 0, expect="OK")
    await env.run("ALIGN", ch, 12, 16, expect="OK")
    await env.run("COMMIT", ch, 13, 0, expect="OK")
    await env.run("LMS", ch, 14, lms_arg(), 4, expect="STALE_CAPTURE")
    s = await env.status(ch)
    assert (s["round"], s["lease"], s["capture"]) == (4, 1, 1), s

    # NO_CAPTURE and NOT_ALIGNED, each keeping the lease it found
    engines.queue(CAPTURE_ENGINE, status="CAPTURE_ABORT")
    await env.run("CAPTURE", ch, 15, 256, 0, expect="CAPTURE_ABORT")
    await env.run("LMS", ch, 16, lms_arg(), 4, expect="NO_CAPTURE")
    await env.run("CAPTURE", ch, 17, 256, 0, expect="OK")
    await env.run("LMS", ch, 18, lms_arg(), 4, expect="NOT_ALIGNED")
    assert (await env.status(ch))["lease"] == 1
    engines.queue(ALIGN_ENGINE, status="ALIGN_RANGE")
    await env.run("ALIGN", ch, 19, 16, expect="ALIGN_RANGE")
    await env.run("LMS", ch, 20, lms_arg(), 4, expect="NOT_ALIGNED")
    job = await verify(env, ch, 21, 0.0503)
    assert (job["verify"], job["ep_base"], job["ep_prev"]) == (1, f32(0.0502), f32(0.0501)), job

    # a table commit that times out keeps its candidate, and a failed LMS drops it
    await lms(env, ch, 22, 0.0504)
    await env.write(WAIT_TIMEOUT, 300)
    ingress.tag_blocked[ch] = True
    await env.run("COMMIT", ch, 23, 2, expect="TIMEOUT")
    ingress.tag_blocked[ch] = False
    s = await env.status(ch)
    assert (s["lut"], s["armed"], s["state"]) == (1, 0, STATES["POLY"]), s
    await env.run("CAPTURE", ch, 24, 256, 0, expect="OK")
    await env.run("LMS", ch, 25, lms_arg(), 4, expect="NOT_ALIGNED")
    assert (await env.status(ch))["lut"] == 0
    await env.run("COMMIT", ch, 26, 0, expect="NOTHING_STAGED")

    # FAULT after the range checks and before the state checks
    dut.plim_trip.value = 1 << ch
    await ClockCycles(dut.clk, 4)
    await env.run("LMS", ch, 27, lms_arg(), 4, expect="FAULT")
    await env.run("LMS", ch, 28, lms_arg(mu=32), 4, expect="BAD_COMMAND")
    dut.plim_trip.value = 0
    await env.run("CLEAR", ch, 29, expect="OK")


@cocotb.test()
async def test_lms_verifies_polynomial(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    ch = 0
    await converge(env, ch)

    # an LMS measures the unverified polynomial commit first; kept but far from round three
    engines.queue(SOLVE_ENGINE, ep=0.06)
    await env.run("SOLVE", ch, 1, LAMBDA, expect="OK")
    await env.run("COMMIT", ch, 2, 0, expect="OK")
    await env.run("CAPTURE", ch, 3, 512, 0, expect="OK")
    await env.run("ALIGN", ch, 4, 16, expect="OK")
    job = await lms(env, ch, 5, 0.07)
    assert (job["verify"], job["ep_base"], job["ep_prev_valid"], job["ep_prev"]) == (
        1, f32(0.06), 1, f32(0.0501)), job
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"], s["lut"]) == (STATES["POLY"], 4, 0, 1), s

    # the candidate staged by that LMS still commits
    await env.run("COMMIT", ch, 6, 0, expect="OK")
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"]) == (STATES["TABLE"], 4, 0), s

    # a trip in TABLE enters FAULT, which only CLEAR leaves
    dut.plim_trip.value = 1 << ch
    await ClockCycles(dut.clk, 4)
    await env.run("VERIFY", ch, 30, expect="FAULT")
    s = await env.status(ch)
    assert (s["state"], s["fault"]) == (STATES["FAULT"], 1), s
    dut.plim_trip.value = 0
    await env.run("CLEAR", ch, 7, expect="OK")
    assert (await env.status(ch))["state"] == STATES["IDLE"]

    # an LMS that finds a rise rolls the polynomial back and keeps the convergence
    await converge(env, ch)
    engines.queue(SOLVE_ENGINE, ep=0.04)
    await env.run("SOLVE", ch, 8, LAMBDA, expect="OK")
    await env.run("COMMIT", ch, 9, 0, expect="OK")
    await env.run("CAPTURE", ch, 10, 512, 0, expect="OK")
    await env.run("ALIGN", ch, 11, 16, expect="OK")
    job = await lms(env, ch, 12, 0.2, expect="ROLLED_BACK")
    assert (job["verify"], job["ep_base"]) == (1, f32(0.04)), job
    assert ingress.arms[-1][1] == dict(at=0, sample=ingress.arms[-1][1]["sample"], lut=0, poly=1)
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"], s["poly"], s["lut"], s["lease"]) == (
        STATES["POLY"], 3, 1, 0, 0, 0), s

    # a close one keeps the channel converged
    engines.queue(SOLVE_ENGINE, ep=0.0501)
    await env.run("CAPTURE", ch, 13, 512, 0, expect="OK")
    await env.run("ALIGN", ch, 14, 16, expect="OK")
    await env.run("SOLVE", ch, 15, LAMBDA, expect="OK")
    await env.run("COMMIT", ch, 16, 0, expect="OK")
    await env.run("CAPTURE", ch, 17, 512, 0, expect="OK")
    await env.run("ALIGN", ch, 18, 16, expect="OK")
    job = await lms(env, ch, 19, 0.0502)
    assert (job["verify"], job["ep_prev"]) == (1, f32(0.0501)), job
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"], s["lut"]) == (STATES["POLY"], 4, 1, 1), s


@cocotb.test()
async def test_lms_fault(dut):
    env = await bench(dut)
    engines = env.engines
    a = min(1, env.channels - 1)
    b = env.other(a)
    await env.write(LEASE_TIMEOUT, 50)
    await converge(env, a)

    # a trip aborts the LMS; the solver takes 80 cycles to stop and the lease waits for it
    engines.abort_cycles = 80
    engines.queue(SOLVE_ENGINE, ep=0.05, cycles=3000)
    await env.push(OPCODES["LMS"], a, 1, lms_arg(), 4)
    for _ in range(1000):
        if engines.jobs[-1]["kind"] == JOBS["LMS"]:
            break
        await ClockCycles(dut.clk, 1)
    assert engines.jobs[-1]["kind"] == JOBS["LMS"], engines.jobs[-1]
    job = engines.jobs[-1]
    if b != a:
        await env.push(OPCODES["CAPTURE"], b, 2, 256, 0)
    await ClockCycles(dut.clk, 30)
    dut.plim_trip.value = 1 << a
    await ClockCycles(dut.clk, 20)
    s = await env.status(a)
    assert (s["state"], s["lease"]) == (STATES["FAULT"], 1), s
    assert job["done"] is None
    assert await env.pop() is None

    record = await env.record()
    assert (record["channel"], record["opcode"], record["status"]) == (a, OPCODES["LMS"], "FAULT")
    assert job["done"] is not None
    s = await env.status(a)
    assert (s["state"], s["lut"], s["lease"]) == (STATES["FAULT"], 0, 0), s
    if b != a:
        record = await env.record()
        assert (record["channel"], record["status"]) == (b, "OK"), record
        capture = [j for j in engines.jobs if j["kind"] == JOBS["CAPTURE"] and j["channel"] == b]
        assert capture[-1]["accepted"] > job["done"], (capture[-1], job)
    engines.abort_cycles = 0
    dut.plim_trip.value = 0
    await env.run("CLEAR", a, 3, expect="OK")
    assert (await env.status(a))["state"] == STATES["IDLE"]


@cocotb.test()
async def test_verify_floor(dut):
    env = await bench(dut)
    engines = env.engines
    ch = 0
    margin = await env.read(VERIFY_MARGIN)
    reset_floor = await env.read(VERIFY_FLOOR)
    assert (margin, reset_floor) == (0x3F600000, 0x33D6BF95)
    floor = f32(0.05)

    # at the reset floor, one step above base (1 + margin) + floor rolls back
    limit = rise_limit(f32(0.4), margin, reset_floor)
    await env.stage_polynomial(ch, ep=0.4)
    await env.run("COMMIT", ch, 1, 0, expect="OK")
    job = await verify(env, ch, 2, f32_value(limit + 1), expect="ROLLED_BACK")
    assert job["ep_base"] == f32(0.4), job
    assert (await env.status(ch))["state"] == STATES["IDLE"]

    # the floor raises the limit, and EP exactly at the limit is kept
    await env.write(VERIFY_FLOOR, floor)
    limit = rise_limit(f32(0.4), margin, floor)
    assert f32_value(limit) > 0.55
    await env.stage_polynomial(ch, ep=0.4)
    await env.run("COMMIT", ch, 3, 0, expect="OK")
    await verify(env, ch, 4, f32_value(limit))
    s = await env.status(ch)
    assert (s["state"], s["round"]) == (STATES["POLY"], 1), s

    # SOLVE uses the same limit, and one step above it rolls back
    engines.queue(SOLVE_ENGINE, ep=0.3)
    await env.run("SOLVE", ch, 5, LAMBDA, expect="OK")
    await env.run("COMMIT", ch, 6, 0, expect="OK")
    await env.run("CAPTURE", ch, 7, 256, 0, expect="OK")
    await env.run("ALIGN", ch, 8, 16, expect="OK")
    limit = rise_limit(f32(0.3), margin, floor)
    engines.queue(SOLVE_ENGINE, ep=f32_value(limit + 1))
    await env.run("SOLVE", ch, 9, LAMBDA, expect="ROLLED_BACK")
    s = await env.status(ch)
    assert (s["state"], s["round"], s["poly"]) == (STATES["POLY"], 1, 0), s


SHADOW_EMPTY, SHADOW_STAGED, SHADOW_PREVIOUS = range(3)


def slot_state(dut, ch):
    """Shadow state of the table stage and the two version numbers, which no register shows."""
    slot = dut.u_seq.g_slot[ch].u_slot
    versions = int(slot.versions_q.value)
    return dict(shadow_lut=int(slot.shadow_lut_q.value), poly_version=versions >> 8,
                lut_version=versions & 0xFF)


@cocotb.test()
async def test_lms_mu_range(dut):
    env = await bench(dut)
    n = env.channels
    ch = n - 1

    # exponents 0 to 3 fail the field check ahead of the state checks, 4 passes it
    if n < 8:
        await env.run("LMS", n, 1, lms_arg(mu=3), 4, expect="BAD_CHANNEL")
    for mu in range(4):
        await env.run("LMS", ch, 2, lms_arg(mu=mu), 4, expect="BAD_COMMAND")
    await env.run("LMS", ch, 3, lms_arg(mu=4), 4, expect="NOT_CONVERGED")

    # on a converged channel the refusals keep the lease and stage nothing
    await converge(env, ch)
    jobs = len(env.engines.jobs)
    for mu in range(4):
        await env.run("LMS", ch, 4, lms_arg(mu=mu), 4, expect="BAD_COMMAND")
    assert len(env.engines.jobs) == jobs
    s = await env.status(ch)
    assert (s["lut"], s["lease"], s["aligned"]) == (0, 1, 1), s
    await lms(env, ch, 5, 0.0502, mu=4, sweeps=1)
    assert (await env.status(ch))["lut"] == 1

    # BAD_COMMAND comes before FAULT
    dut.plim_trip.value = 1 << ch
    await ClockCycles(dut.clk, 4)
    await env.run("LMS", ch, 6, lms_arg(mu=3), 4, expect="BAD_COMMAND")
    await env.run("LMS", ch, 7, lms_arg(mu=4), 4, expect="FAULT")
    dut.plim_trip.value = 0
    await env.run("CLEAR", ch, 8, expect="OK")


@cocotb.test()
async def test_verify_align_range(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    ch = min(1, env.channels - 1)

    # an unverified polynomial commit whose recapture cannot be aligned is rolled back to IDLE
    await env.stage_polynomial(ch, ep=0.4)
    await env.run("COMMIT", ch, 1, 0, expect="OK")
    arms = len(ingress.arms)
    engines.queue(ALIGN_ENGINE, status="ALIGN_RANGE")
    await env.run("VERIFY", ch, 2, expect="ROLLED_BACK")
    kinds = [job["kind"] for job in engines.jobs[-2:]]
    assert kinds == [JOBS["CAPTURE"], JOBS["ALIGN"]], kinds
    assert len(ingress.arms) == arms + 1
    assert ingress.arms[-1][1] == dict(at=0, sample=ingress.arms[-1][1]["sample"], lut=0, poly=1)
    s = await env.status(ch)
    assert (s["state"], s["round"], s["poly"], s["armed"], s["lease"], s["aligned"]) == (
        STATES["IDLE"], 0, 0, 0, 0, 0), s
    assert slot_state(dut, ch)["poly_version"] == 0
    assert await env.read(chan(ch, CH_EP)) == f32(0.4)
    await env.run("VERIFY", ch, 3, expect="STATE")

    # once the commit is verified, ALIGN_RANGE is returned as such and the lease is kept
    await env.stage_polynomial(ch, ep=0.4)
    await env.run("COMMIT", ch, 4, 0, expect="OK")
    await verify(env, ch, 5, 0.3)
    arms = len(ingress.arms)
    engines.queue(ALIGN_ENGINE, status="ALIGN_RANGE")
    await env.run("VERIFY", ch, 6, expect="ALIGN_RANGE")
    assert len(ingress.arms) == arms
    s = await env.status(ch)
    assert (s["state"], s["round"], s["lease"], s["capture"], s["aligned"]) == (
        STATES["POLY"], 1, 1, 1, 0), s
    assert slot_state(dut, ch)["poly_version"] == 1

    # an unverified first table commit goes the same way, back to POLY
    await env.run("CLEAR", ch, 7, expect="OK")
    await converge(env, ch)
    await lms(env, ch, 8, 0.05)
    await env.run("COMMIT", ch, 9, 0, expect="OK")
    assert slot_state(dut, ch) == dict(shadow_lut=SHADOW_PREVIOUS, poly_version=3, lut_version=1)
    engines.queue(ALIGN_ENGINE, status="ALIGN_RANGE")
    await env.run("VERIFY", ch, 10, expect="ROLLED_BACK")
    assert ingress.arms[-1][1] == dict(at=0, sample=ingress.arms[-1][1]["sample"], lut=1, poly=0)
    s = await env.status(ch)
    assert (s["state"], s["round"], s["converged"], s["lut"], s["lease"]) == (
        STATES["POLY"], 3, 1, 0, 0), s
    assert slot_state(dut, ch) == dict(shadow_lut=SHADOW_EMPTY, poly_version=3, lut_version=0)

    # a later table commit rolled back from TRACKING returns to TRACKING
    for fit, measured in [(0.05, 0.03), (0.0301, 0.0302)]:
        await env.run("CAPTURE", ch, 11, 1024, 0, expect="OK")
        await env.run("ALIGN", ch, 12, 16, expect="OK")
        await lms(env, ch, 13, fit)
        await env.run("COMMIT", ch, 14, 0, expect="OK")
        await verify(env, ch, 15, measured)
    assert (await env.status(ch))["state"] == STATES["TRACKING"]
    await lms(env, ch, 16, 0.0303)
    await env.run("COMMIT", ch, 17, 0, expect="OK")
    assert slot_state(dut, ch)["lut_version"] == 3
    engines.queue(ALIGN_ENGINE, status="ALIGN_RANGE")
    await env.run("VERIFY", ch, 18, expect="ROLLED_BACK")
    s = await env.status(ch)
    assert (s["state"], s["round"], s["lut"], s["lease"]) == (STATES["TRACKING"], 3, 0, 0), s
    assert slot_state(dut, ch) == dict(shadow_lut=SHADOW_EMPTY, poly_version=3, lut_version=2)
    assert await env.read(chan(ch, CH_EP)) == f32(0.0303)


@cocotb.test()
async def test_lms_singular(dut):
    env = await bench(dut)
    engines, ingress = env.engines, env.ingress
    ch = env.channels - 1
    await converge(env, ch)

    # a refused table in POLY stages nothing and ends the lease
    engines.queue(SOLVE_ENGINE, status="SINGULAR", ep=0.0502)
    await env.run("LMS", ch, 1, lms_arg(), 4, expect="SINGULAR")
    assert engines.jobs[-1]["kind"] == JOBS["LMS"]
    s = await env.status(ch)
    assert (s["state"], s["lut"], s["lease"], s["capture"], s["aligned"]) == (
        STATES["POLY"], 0, 0, 1, 1), s
    assert slot_state(dut, ch)["shadow_lut"] == SHADOW_EMPTY
    assert await env.read(chan(ch, CH_EP)) == f32(0.0502)

    # table round one, kept by VERIFY
    await lms(env, ch, 2, 0.05)
    await env.run("COMMIT", ch, 3, 0, expect="OK")
    await verify(env, ch, 4, 0.03)
    assert (await env.status(ch))["state"] == STATES["TABLE"]

    # round two is measured by an LMS that ends SINGULAR: kept, its EP recorded, no table test
    await lms(env, ch, 5, 0.0301)
    await env.run("COMMIT", ch, 6, 0, expect="OK")
    await env.run("CAPTURE", ch, 7, 1024, 0, expect="OK")
    await env.run("ALIGN", ch, 8, 16, expect="OK")
    assert slot_state(dut, ch) == dict(shadow_lut=SHADOW_PREVIOUS, poly_version=3, lut_version=2)
    arms = len(ingress.arms)
    engines.queue(SOLVE_ENGINE, status="SINGULAR", ep=0.0302, close=1)
    await env.run("LMS", ch, 9, lms_arg(), 4, expect="SINGULAR")
    job = engines.jobs[-1]
    assert (job["kind"], job["verify"], job["ep_base"], job["ep_prev_valid"], job["ep_prev"]) == (
        JOBS["LMS"], 1, f32(0.0301), 1, f32(0.03)), job
    assert len(ingress.arms) == arms
    s = await env.status(ch)
    assert (s["state"], s["lut"], s["lease"]) == (STATES["TABLE"], 0, 0), s
    assert slot_state(dut, ch) == dict(shadow_lut=SHADOW_PREVIOUS, poly_version=3, lut_version=2)
    assert await env.read(chan(ch, CH_EP)) == f32(0.0302)
    await env.run("COMMIT", ch, 10, 0, expect="NOTHING_STAGED")

    # the next LMS takes the lease again, finds round two verified and its EP kept
    job = await lms(env, ch, 11, 0.0303)
    assert job["verify"] == 0, job
    await env.run("COMMIT", ch, 12, 0, expect="OK")
    job = await verify(env, ch, 13, 0.0304)
    assert (job["ep_prev_valid"], job["ep_prev"]) == (1, f32(0.0302)), job
    assert (await env.status(ch))["state"] == STATES["TRACKING"]

    # a refused table after a staged one drops the staged flag and writes nothing
    await lms(env, ch, 14, 0.0305)
    assert slot_state(dut, ch)["shadow_lut"] == SHADOW_STAGED
    engines.queue(SOLVE_ENGINE, status="SINGULAR", ep=0.0306)
    await env.run("LMS", ch, 15, lms_arg(), 4, expect="SINGULAR")
    s = await env.status(ch)
    assert (s["state"], s["lut"], s["lease"]) == (STATES["TRACKING"], 0, 0), s
    await env.run("COMMIT", ch, 16, 0, expect="NOTHING_STAGED")
