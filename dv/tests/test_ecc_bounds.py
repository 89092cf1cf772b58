from top_runner import run_top


def test_ecc_left_out_carried():
    run_top("EccLeftOutCarried", "small", "ecc_bound_tests")


def test_ecc_oldest_urgent_line():
    run_top("EccOldestUrgentLine", "small", "ecc_bound_tests")


def test_ecc_write_queue_status():
    run_top("EccWriteQueueStatus", "small", "ecc_bound_tests")
