import pytest

from top_runner import run_top


def test_power_hold_probe():
    run_top("PowerHoldProbe", "small", "probe_tests", seed=144)


# all-bank refresh, a PHY update requested in the power-down entry and held 1,970 cycles
def test_power_hold_probe_pde_after_hold():
    run_top("PowerHoldProbe", "small", "probe_tests", seed=130)


# per-bank refresh at a derating shift of 1, with credits every 58 cycles during a per-bank repayment
def test_power_hold_probe_pde_at_limit():
    run_top("PowerHoldProbe", "small", "probe_tests", seed=108)


# FALLBACK_CYCLES 0, so the repayment after a retraining hold is per bank
def test_power_hold_probe_repaid_per_bank():
    run_top("PowerHoldProbe", "small", "probe_tests", seed=151)


# per-bank refresh repaid by REFABs after an update hold, with the derating falling in between
def test_power_hold_probe_repaid_all_bank():
    run_top("PowerHoldProbe", "small", "probe_tests", seed=159)


# settings drawn from the seed, run by make sweep (SWEEP_ONLY in dv/conftest.py)
DRAWN = [("small", seed) for seed in range(101, 161)]


@pytest.mark.parametrize("build,seed", DRAWN)
def test_power_hold_probe_drawn(build, seed):
    run_top("PowerHoldProbe", build, "probe_tests", seed=seed)
