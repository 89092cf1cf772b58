from top_runner import run_top


def test_temp_derate_steps():
    run_top("TempDerateSteps", "small", "temp_tests")
