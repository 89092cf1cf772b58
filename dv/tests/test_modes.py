import pytest

from top_runner import run_top


def test_write_watermarks():
    run_top("WriteWatermarks", "small", "mode_tests")


@pytest.mark.parametrize("qos", ["high_first", "equal"])
def test_qos_priority(qos):
    name = "".join(word.capitalize() for word in qos.split("_"))
    run_top(f"Qos{name}", "small", "mode_tests")


def test_kept_row_bound():
    run_top("KeptRowBound", "small", "mode_tests", seed=3)



# settings drawn from the seed, run by make sweep (SWEEP_ONLY in dv/conftest.py)
# the test places its traffic on channel 0 of the small build's map, so it has no large-build run
@pytest.mark.parametrize("build,seed", [("small", seed) for seed in range(11, 41)])
def test_kept_row_bound_drawn(build, seed):
    run_top("KeptRowBoundDrawn", build, "mode_tests", seed=seed)
