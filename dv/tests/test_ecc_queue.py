import pytest

from top_runner import run_top


@pytest.mark.parametrize("build", ["small", "large"])
def test_ecc_queue_groups(build):
    run_top("EccQueueGroups", build, "ecc_queue_tests")


def test_ecc_queue_thrash():
    run_top("EccQueueThrash", "small", "ecc_queue_tests")


def test_ecc_queue_idle_latency():
    run_top("EccQueueIdleLatency", "small", "ecc_queue_tests")
