import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_same_address(build):
    run_top("SameAddress", build, "review_tests", seed=2)


def test_dr1_window():
    run_top("Dr1Window", "small", "review_tests")


def test_dr2_overwrite():
    run_top("Dr2Overwrite", "small", "review_tests")


def test_dr3_urgent_chain():
    run_top("Dr3UrgentChain", "small", "review_tests")


def test_dr4_interleave_quota():
    run_top("Dr4InterleaveQuota", "large", "review_tests")


def test_dr5_refresh_meets_hits():
    run_top("Dr5RefreshMeetsHits", "small", "review_tests")


def test_review_chained_write():
    run_top("ReviewChainedWrite", "small", "review_tests")


def test_review_act_capture():
    run_top("ReviewActCapture", "small", "review_tests")


def test_dr19_update_retrain():
    run_top("Dr19UpdateRetrain", "small", "review_tests")


def test_dr19_held_switch_update():
    run_top("Dr19HeldSwitchUpdate", "small", "review_tests")


def test_dr21_switch_after_self_refresh():
    run_top("Dr21SwitchAfterSelfRefresh", "large", "review_tests")


def test_dr19_held_switch_short_window():
    run_top("Dr19HeldSwitchShortWindow", "small", "review_tests")


def test_dr21_switch_after_self_refresh_paydown():
    run_top("Dr21SwitchAfterSelfRefreshPaydown", "large", "review_tests")


def test_dr21_switch_after_self_refresh_release():
    run_top("Dr21SwitchAfterSelfRefreshRelease", "large", "review_tests")
