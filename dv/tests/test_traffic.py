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


@pytest.mark.parametrize("variant", ["closed_no_fast_act", "open_short_age"])
def test_random_settings(variant):
    name = "".join(word.capitalize() for word in variant.split("_"))
    run_top(f"Random{name}", "small", "traffic_tests", seed=3)
