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
