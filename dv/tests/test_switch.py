import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_switch_ignored(build):
    run_top("SwitchIgnored", build, "switch_tests")


def test_switch_long_drain():
    run_top("SwitchLongDrain", "large", "switch_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_switch_reads_in_flight(build):
    run_top("SwitchReadsInFlight", build, "switch_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_phy_read_delay(build):
    run_top("PhyReadDelay", build, "switch_tests")


def test_phy_read_delay_switch():
    run_top("PhyReadDelaySwitch", "small", "switch_tests")


def test_phy_read_delay_power():
    run_top("PhyReadDelayPower", "small", "switch_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_switch_paydown(build):
    run_top("SwitchPaydown", build, "switch_tests")


def test_switch_paydown_low_limit():
    run_top("SwitchPaydownLowLimit", "large", "switch_tests")


def test_switch_hold_paydown():
    run_top("SwitchHoldPaydown", "small", "switch_tests")


def test_switch_paydown_all_bank():
    run_top("SwitchPaydownAllBank", "large", "switch_tests")
