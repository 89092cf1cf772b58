import pytest

from top_runner import run_top


@pytest.mark.xfail(reason="K75: a row opened for a read in bank 0 of channel 0 is kept through "
                          "a write mode of about 600 cycles, in which the writes to bank 0 are "
                          "not eligible, so the drain ends with writes to bank 0 alone, one per "
                          "row cycle. Channel 2 waits about 1,050 cycles at the join, and its debt "
                          "counted from the commands reaches 10 against a limit of 8.",
                   strict=False)
def test_switch_full_queues():
    run_top("SwitchFullQueues", "large", "ops_tests")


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
