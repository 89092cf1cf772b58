import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_init_traffic(build):
    run_top("InitTraffic", build, "traffic_tests", seed=1)


@pytest.mark.parametrize("build", BUILDS)
def test_bursts(build):
    run_top("Bursts", build, "traffic_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_random_mixed(build):
    run_top("RandomMixed", build, "traffic_tests", seed=3)
