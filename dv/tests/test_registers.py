import pytest

from top_runner import run_top


@pytest.mark.parametrize("build", ["small", "large"])
def test_register_sweep(build):
    run_top("RegisterSweep", build, "register_tests")
