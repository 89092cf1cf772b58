from top_runner import run_top


def test_ecc_queue_groups():
    run_top("EccQueueGroups", "small", "ecc_queue_tests")


def test_ecc_queue_thrash():
    run_top("EccQueueThrash", "small", "ecc_queue_tests")


def test_ecc_queue_idle_latency():
    run_top("EccQueueIdleLatency", "small", "ecc_queue_tests")
