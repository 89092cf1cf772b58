from top_runner import run_top


def test_counters_snapshot():
    run_top("CountersSnapshot", "small", "perf_tests")


def test_return_path_stall():
    run_top("ReturnPathStall", "large", "perf_tests")


def test_qos_aging():
    run_top("QosAging", "large", "perf_tests")
