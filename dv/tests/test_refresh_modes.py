import pytest

from top_runner import run_top


@pytest.mark.parametrize("build", ["small", "large"])
def test_refresh_all_bank(build):
    run_top("RefreshAllBank", build, "refresh_tests")


def test_refresh_pull_in():
    run_top("RefreshPullIn", "small", "refresh_tests")


@pytest.mark.parametrize("fallback", ["on", "off"])
def test_refresh_fallback(fallback):
    run_top(f"RefreshFallback{fallback.capitalize()}", "small", "refresh_tests")
