import pytest

from top_runner import run_top


@pytest.mark.parametrize("build", ["small", "large"])
def test_refresh_limit_per_bank(build):
    run_top("DebtAtLimitPerBank", build, "limit_tests")


def test_refresh_limit_per_bank_high():
    run_top("DebtAtLimitPerBankHigh", "small", "limit_tests")


def test_refresh_limit_per_bank_lowest():
    run_top("DebtAtLimitPerBankLowest", "small", "limit_tests")


def test_refresh_limit_fallback():
    run_top("DebtAtLimitFallback", "small", "limit_tests")


@pytest.mark.parametrize("build", ["small", "large"])
def test_refresh_limit_all_bank(build):
    run_top("DebtAtLimitAllBank", build, "limit_tests")


def test_refresh_limit_all_bank_high():
    run_top("DebtAtLimitAllBankHigh", "small", "limit_tests")


def test_refresh_limit_all_bank_low():
    run_top("DebtAtLimitAllBankLow", "small", "limit_tests")


def test_refresh_limit_constraint():
    run_top("DebtAtLimitConstraint", "small", "limit_tests")


def test_refresh_limit_power_down():
    run_top("DebtAcrossPowerDown", "small", "limit_tests")


def test_refresh_limit_all_bank_no_pull_in():
    run_top("DebtAtLimitAllBankNoPullIn", "small", "limit_tests")


def test_refresh_limit_all_bank_pull_in():
    run_top("DebtAtLimitAllBankPullIn", "small", "limit_tests")


def test_refresh_limit_fallback_repayment():
    run_top("DebtAtLimitFallbackRepayment", "small", "limit_tests")


def test_refresh_limit_low_run_time():
    run_top("LimitLowAtRunTime", "small", "limit_tests")
