import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_address_map_fields(build):
    run_top("AddressMapFields", build, "map_tests")
