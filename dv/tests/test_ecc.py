import pytest

from top_runner import run_top


def test_ecc_reset_values():
    run_top("EccResetValues", "small", "ecc_tests")


def test_ecc_static_settings():
    run_top("EccStaticSettings", "small", "ecc_tests")


@pytest.mark.parametrize("build", ["small", "large"])
def test_ecc_zero_fill(build):
    run_top("EccZeroFill", build, "ecc_tests")


def test_ecc_zero_fill_again():
    run_top("EccZeroFillAgain", "small", "ecc_tests")


def test_ecc_zero_fill_reset():
    run_top("EccZeroFillReset", "small", "ecc_tests")


def test_ecc_column_decerr():
    run_top("EccColumnDecerr", "small", "ecc_tests")


@pytest.mark.parametrize("build", ["small", "large"])
def test_ecc_column_placement(build):
    run_top("EccColumnPlacement", build, "ecc_tests")


def test_ecc_sequential():
    run_top("EccSequential", "small", "ecc_tests")


def test_ecc_single_bit():
    run_top("EccSingleBit", "small", "ecc_tests")


def test_ecc_double_bit():
    run_top("EccDoubleBit", "small", "ecc_tests")


def test_ecc_partial_writes():
    run_top("EccPartialWrites", "small", "ecc_tests")


def test_ecc_cache_thrash():
    run_top("EccCacheThrash", "small", "ecc_tests")


def test_ecc_injection():
    run_top("EccInjection", "small", "ecc_tests")


def test_ecc_poison_chain():
    run_top("EccPoisonChain", "small", "ecc_tests")


def test_ecc_group_traffic():
    run_top("EccGroupTraffic", "small", "ecc_tests")


@pytest.mark.parametrize("hold", ["drain", "hold"])
def test_ecc_switch(hold):
    run_top(f"EccSwitch{hold.capitalize()}", "small", "ecc_flow_tests")


def test_ecc_refresh_limit():
    run_top("EccRefreshLimit", "small", "ecc_stream_tests")


def test_ecc_partial_stream():
    run_top("EccPartialStream", "large", "ecc_stream_tests")


def test_ecc_update_mid_stream():
    run_top("EccUpdateMidStream", "small", "ecc_flow_tests")


def test_ecc_reset_pending():
    run_top("EccResetPending", "small", "ecc_flow_tests")


def test_ecc_fill_states():
    run_top("EccFillStates", "small", "ecc_flow_tests")


def test_ecc_gather_race():
    run_top("EccGatherRace", "small", "ecc_flow_tests")


def test_ecc_fill_errors():
    run_top("EccFillErrors", "small", "ecc_flow_tests")


def test_ecc_read_window():
    run_top("EccReadWindow", "small", "ecc_flow_tests")


def test_ecc_random_traffic():
    run_top("EccRandomTraffic", "large", "ecc_flow_tests")


def test_ecc_progress():
    run_top("EccProgress", "small", "ecc_flow_tests")


def test_ecc_left_out_again():
    run_top("EccLeftOutAgain", "small", "ecc_flow_tests")


def test_ecc_urgent_check_wr():
    run_top("EccUrgentCheckWr", "small", "ecc_flow_tests")


def test_ecc_sequential_stream():
    run_top("EccSequentialStream", "large", "ecc_flow_tests")


def test_ecc_irq_timing():
    run_top("EccIrqTiming", "small", "ecc_flow_tests")


def test_ecc_refetch_bound():
    run_top("EccRefetchBound", "small", "ecc_refetch_tests")


def test_ecc_whole_after_partial():
    run_top("EccWholeAfterPartial", "small", "ecc_flow_tests")



# gaps drawn from the seed, run by make sweep (SWEEP_ONLY in dv/conftest.py)
@pytest.mark.parametrize("build,seed", [("small", seed) for seed in range(11, 41)]
                         + [("large", seed) for seed in range(41, 44)])
def test_ecc_whole_after_partial_drawn(build, seed):
    run_top("EccWholeAfterPartialDrawn", build, "ecc_flow_tests", seed=seed)
