import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_page_timeout(build):
    run_top("PageTimeout", build, "page_tests")


def test_page_idle_from_cas():
    run_top("PageIdleFromCas", "small", "page_tests")


@pytest.mark.parametrize("timeout", ["short", "long"])
def test_page_timeout_set(timeout):
    run_top(f"PageTimeout{timeout.capitalize()}", "small", "page_tests")


def test_page_closed():
    run_top("PageClosed", "small", "page_tests")


def test_page_open():
    run_top("PageOpen", "small", "page_tests")


def test_page_adaptive():
    run_top("PageAdaptive", "small", "page_tests")
