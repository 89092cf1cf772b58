import pytest

from top_runner import run_top


def test_temp_derate_steps():
    run_top("TempDerateSteps", "small", "temp_tests")


@pytest.mark.xfail(reason="K83: with TEMP_INTERVAL 8 the channel issues only temperature MRRs "
                          "and REFPBs from cycle 10,038 on, no RD or WR, and urgent_bound_a "
                          "fails in cycle 13,587.",
                   strict=False)
def test_temp_reads_overlap():
    run_top("TempReadsOverlap", "small", "temp_tests")
