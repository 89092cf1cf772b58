import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_switch_ignored(build):
    run_top("SwitchIgnored", build, "switch_tests")


@pytest.mark.xfail(reason="K75: a channel that has drained waits at the switch join with its "
                          "refresh engine quiet, so its debt counted from the commands passes "
                          "the postpone limit of 8 while the slow channel drains.",
                   strict=False)
def test_switch_long_drain():
    run_top("SwitchLongDrain", "large", "switch_tests")
