from top_runner import run_top


def test_temp_derate_steps():
    run_top("TempDerateSteps", "small", "temp_tests")


def test_temp_reads_overlap():
    run_top("TempReadsOverlap", "small", "temp_tests")
