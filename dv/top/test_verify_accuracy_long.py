import cocotb

from model import control
from test_verify_stats import accuracy_summary, refit_trials

REFITS = 20
LONGEST_REFITS = 10
AGREEMENTS_MIN = 19
TRACKING_LAMBDA = 16
LONGEST_CAPTURE = control.CAP_LEN_MAX


async def accuracy_run(dut, name, refits=REFITS, **options):
    decisions = await refit_trials(dut, refits, **options)
    agreed, text = accuracy_summary(name, decisions)
    dut._log.info(text)
    assert agreed >= refits - (REFITS - AGREEMENTS_MIN), text


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_decision_accuracy_20(dut):
    await accuracy_run(dut, "refits at lambda 2^-20, 1,024 samples")


# The rollback rates of the runs below are firmware guidance. Each run also holds the accuracy rule.
# The run from bring-up is traced through both captures of every refit, which reads no register.
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_refits_tracking_lambda_20(dut):
    await accuracy_run(dut, "refits at lambda 2^-16, 1,024 samples", lambda_exp=TRACKING_LAMBDA)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_refits_tracking_lambda_from_bring_up_20(dut):
    await accuracy_run(dut, "refits at lambda 2^-16 after bring-up at 2^-16, 1,024 samples",
                       lambda_exp=TRACKING_LAMBDA, converge_lambda=TRACKING_LAMBDA, traces=[])


# Ten refits only, because a round on the longest capture takes three times as long.
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def verify_refits_longest_capture_10(dut):
    await accuracy_run(dut, f"refits at lambda 2^-20, {LONGEST_CAPTURE:,} samples", LONGEST_REFITS,
                       length=LONGEST_CAPTURE)
