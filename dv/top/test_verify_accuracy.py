import cocotb

from test_verify_stats import accuracy_summary, refit_trials

SHORT_REFITS = 3


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def verify_decision_accuracy(dut):
    """Every VERIFY of a refit agrees with the model's long-run EP of the refit against the bank it replaced."""
    decisions = await refit_trials(dut, SHORT_REFITS)
    agreed, text = accuracy_summary("refits at lambda 2^-20, 1,024 samples", decisions)
    dut._log.info(text)
    assert agreed == SHORT_REFITS, text
