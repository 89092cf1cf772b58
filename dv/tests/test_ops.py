import pytest

from top_runner import run_top


def test_switch_full_queues():
    run_top("SwitchFullQueues", "large", "ops_tests")


def test_switch_full_queues_after_hold():
    run_top("SwitchFullQueuesAfterHold", "large", "ops_tests")


def test_update_at_refresh_limit():
    run_top("UpdateAtRefreshLimit", "small", "ops_tests")


def test_power_wake():
    run_top("PowerWake", "small", "ops_tests")


def test_review_update_in_sr():
    run_top("ReviewUpdateInSr", "small", "ops_tests")


def test_review_sr_debt():
    run_top("ReviewSrDebt", "small", "ops_tests")


def test_review_refresh_age():
    run_top("ReviewRefreshAge", "small", "ops_tests")


def test_review_urgent_mode():
    run_top("ReviewUrgentMode", "small", "ops_tests")


@pytest.mark.parametrize("build", ["small", "large"])
def test_switch_full_queues_in_hold(build):
    run_top("SwitchFullQueuesInHold", build, "ops_tests")
