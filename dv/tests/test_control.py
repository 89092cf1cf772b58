import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_static_registers(build):
    run_top("StaticRegisters", build, "control_tests")


def test_dr6_first_cycle():
    run_top("FirstCycle", "small", "control_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_errors(build):
    run_top("Errors", build, "control_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_reset_mid_traffic(build):
    run_top("ResetMidTraffic", build, "control_tests", seed=5)


def test_errors_backpressure():
    run_top("ErrorsBackpressure", "small", "control_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_reset_mid_switch(build):
    run_top("ResetMidSwitch", build, "control_tests")


def test_reset_mid_init():
    run_top("ResetMidInit", "small", "control_tests")
