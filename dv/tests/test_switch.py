import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_switch_ignored(build):
    run_top("SwitchIgnored", build, "switch_tests")


def test_switch_long_drain():
    run_top("SwitchLongDrain", "large", "switch_tests")
