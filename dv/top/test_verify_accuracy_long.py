import cocotb

from model import control
from test_verify_stats import accuracy_summary, refit_trials

REFITS = 20
AGREEMENTS_MIN = 19
TRACKING_LAMBDA = 16
LONGEST_CAPTURE = control.CAP_LEN_MAX


async def accuracy_run(dut, name, **options):
    decisions = await refit_trials(dut, REFITS, **options)
    agreed, text = accuracy_summary(name, decisions)
    dut._log.info(text)
    assert agreed >= AGREEMENTS_MIN, text


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_decision_accuracy_20(dut):
    await accuracy_run(dut, "refits at lambda 2^-20, 1,024 samples")


# The rollback rate of these two runs is firmware guidance. Each also holds the accuracy rule.
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_refits_tracking_lambda_20(dut):
    await accuracy_run(dut, "refits at lambda 2^-16, 1,024 samples", lambda_exp=TRACKING_LAMBDA)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def verify_refits_longest_capture_20(dut):
    await accuracy_run(dut, f"refits at lambda 2^-20, {LONGEST_CAPTURE:,} samples", length=LONGEST_CAPTURE)
