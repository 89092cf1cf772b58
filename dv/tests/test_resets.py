import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_reset_in_traffic(build):
    run_top("ResetInTraffic", build, "reset_tests")


def test_reset_in_power_down():
    run_top("ResetInPowerDown", "small", "reset_tests")


def test_reset_in_self_refresh():
    run_top("ResetInSelfRefresh", "small", "reset_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_reset_in_switch(build):
    run_top("ResetInSwitch", build, "reset_tests")
