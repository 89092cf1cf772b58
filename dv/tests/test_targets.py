from top_runner import run_top


def test_target_idle_latency():
    run_top("TargetIdleLatency", "large", "target_tests")


def test_target_sequential():
    run_top("TargetSequential", "large", "target_tests")


def test_target_random():
    run_top("TargetRandom", "large", "target_tests")
