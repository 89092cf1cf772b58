import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_switch_ignored(build):
    run_top("SwitchIgnored", build, "switch_tests")
