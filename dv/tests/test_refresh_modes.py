import pytest

from model.refresh_debt import hold_fits, per_bank_holds, refresh_keeps_up
from model.timing import load_timing_sets
from top_runner import run_top

# highest derating shift at which the tests run per-bank refresh, and the PHY holds of the
# derated hold, hold resume and fallback tests with their derating shift and postpone limit
PER_BANK_SHIFT = 1
ALL_BANK_SHIFT = 2
HOLDS = [(2000, 2, 32), (1500, 0, 32), (22 * 117, 0, 16)]
WINDOW = 144


@pytest.mark.parametrize("point", range(4))
def test_refresh_timing_sets(point):
    timing = load_timing_sets()[point]
    for shift in range(PER_BANK_SHIFT + 1):
        assert per_bank_holds(timing, shift), \
            f"point {point}: tPBR2PBR {timing.t_pbr2pbr} breaks the per-bank constraint at " \
            f"derating shift {shift}"
    for shift in range(ALL_BANK_SHIFT + 1):
        assert refresh_keeps_up(timing, shift), \
            f"point {point}: refresh cannot keep up at derating shift {shift}"
    for hold, shift, limit in HOLDS:
        assert hold_fits(timing, shift, hold, limit, WINDOW), \
            f"point {point}: a hold of {hold} cycles at shift {shift} and postpone limit " \
            f"{limit} does not fit the headroom"


@pytest.mark.parametrize("build", ["small", "large"])
def test_refresh_all_bank(build):
    run_top("RefreshAllBank", build, "refresh_tests")


def test_refresh_pull_in():
    run_top("RefreshPullIn", "small", "refresh_tests")


@pytest.mark.parametrize("fallback", ["on", "off"])
def test_refresh_fallback(fallback):
    run_top(f"RefreshFallback{fallback.capitalize()}", "small", "refresh_tests")


def test_refresh_per_bank_constraint():
    run_top("RefreshPerBankConstraint", "small", "refresh_tests")


def test_refresh_derate_during_urgent():
    run_top("RefreshDerateDuringUrgent", "small", "refresh_tests")


def test_refresh_rounds_after_repayment():
    run_top("RefreshRoundsAfterRepayment", "small", "refresh_tests")


def test_refresh_derate_fall():
    run_top("RefreshDerateFall", "small", "refresh_tests")


# long PHY holds with FALLBACK_CYCLES 0, repaid by REFPBs that meet the round
def test_refresh_rounds_long_holds():
    run_top("RefreshRoundsLongHolds", "small", "refresh_tests")



# postpone limit 28 and FALLBACK_CYCLES 0, so that every hold is repaid by REFPBs
def test_refresh_rounds_fallback_off():
    run_top("RefreshRoundsDrawn", "small", "refresh_tests", seed=54)


# postpone limit 36, where traffic to other banks stopped between two REFPBs at seed 39
def test_refresh_derate_fall_limit36():
    run_top("RefreshDerateFallDrawn", "small", "refresh_tests", seed=39)


# settings drawn from the seed, run by make sweep (SWEEP_ONLY in dv/conftest.py)
DRAWN = [("small", seed) for seed in range(11, 41)] + [("large", seed) for seed in range(41, 44)]


@pytest.mark.parametrize("build,seed", DRAWN)
def test_refresh_rounds_drawn(build, seed):
    run_top("RefreshRoundsDrawn", build, "refresh_tests", seed=seed)


@pytest.mark.parametrize("build,seed", DRAWN)
def test_refresh_derate_fall_drawn(build, seed):
    run_top("RefreshDerateFallDrawn", build, "refresh_tests", seed=seed)
