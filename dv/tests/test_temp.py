import pytest

from top_runner import run_top


@pytest.mark.xfail(reason="K75: with power-down held off at the postpone limit, a temperature "
                          "MRR waits behind at-limit refreshes for over 500 cycles, so two reads "
                          "without a power-down between them are 178 cycles apart instead of 700.",
                   strict=False)
def test_temp_derate_steps():
    run_top("TempDerateSteps", "small", "temp_tests")


def test_temp_reads_overlap():
    run_top("TempReadsOverlap", "small", "temp_tests")
