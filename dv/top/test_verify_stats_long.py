import cocotb

from test_verify_stats import good_bank_trials, worse_bank_trials

TRIALS = 20
GOOD_ROLLBACKS_MAX = 1
WORSE_ROLLBACKS_MIN = 19


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_keeps_good_bank_20(dut):
    rolled, text = await good_bank_trials(dut, TRIALS)
    assert rolled <= GOOD_ROLLBACKS_MAX, text


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_rolls_back_worse_bank_20(dut):
    rolled, text = await worse_bank_trials(dut, TRIALS)
    assert rolled >= WORSE_ROLLBACKS_MIN, text
