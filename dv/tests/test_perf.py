import pytest

from top_runner import run_top


@pytest.mark.parametrize("build", ["small", "large"])
def test_counters_snapshot(build):
    run_top("CountersSnapshot", build, "perf_tests")


def test_return_path_stall():
    run_top("ReturnPathStall", "large", "perf_tests")


def test_qos_aging():
    run_top("QosAging", "large", "perf_tests")
