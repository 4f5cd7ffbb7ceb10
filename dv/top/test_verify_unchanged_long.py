import cocotb

from test_verify_unchanged import unchanged_bank_trials

TRIALS = 20
ROLLBACKS_MAX = 1


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_keeps_unchanged_bank_20(dut):
    rolled, text = await unchanged_bank_trials(dut, TRIALS)
    assert rolled <= ROLLBACKS_MAX, text
