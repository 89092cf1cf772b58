import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


@pytest.mark.parametrize("build", BUILDS)
def test_switch_ignored(build):
    run_top("SwitchIgnored", build, "switch_tests")


def test_switch_long_drain():
    run_top("SwitchLongDrain", "large", "switch_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_switch_reads_in_flight(build):
    run_top("SwitchReadsInFlight", build, "switch_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_phy_read_delay(build):
    run_top("PhyReadDelay", build, "switch_tests")


def test_phy_read_delay_switch():
    run_top("PhyReadDelaySwitch", "small", "switch_tests")


def test_phy_read_delay_power():
    run_top("PhyReadDelayPower", "small", "switch_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_switch_paydown(build):
    run_top("SwitchPaydown", build, "switch_tests")


def test_switch_paydown_low_limit():
    run_top("SwitchPaydownLowLimit", "large", "switch_tests")


def test_switch_hold_paydown():
    run_top("SwitchHoldPaydown", "small", "switch_tests")


def test_switch_paydown_all_bank():
    run_top("SwitchPaydownAllBank", "large", "switch_tests")


# (build, seed) of the random switch variants; the read delay and the lengthened timing sets
# are drawn from the seed
SWEEP_RUNS = [("small", seed) for seed in range(1, 9)] + [("large", seed) for seed in (2, 3)]


@pytest.mark.parametrize("build,seed", SWEEP_RUNS, ids=[f"{b}-seed{s}" for b, s in SWEEP_RUNS])
def test_switch_delay_sweep(build, seed):
    run_top("SwitchDelaySweep", build, "switch_tests", seed=seed)


@pytest.mark.parametrize("build,seed", SWEEP_RUNS, ids=[f"{b}-seed{s}" for b, s in SWEEP_RUNS])
def test_switch_timing_sweep(build, seed):
    run_top("SwitchTimingSweep", build, "switch_tests", seed=seed)


@pytest.mark.parametrize("seed", range(1, 9), ids=[f"seed{s}" for s in range(1, 9)])
def test_phy_read_delay_power_sweep(seed):
    run_top("PhyReadDelayPowerSweep", "small", "switch_tests", seed=seed)


PAYDOWN_RUNS = [("small", seed) for seed in range(1, 7)] + [("large", seed) for seed in (2, 3)]


@pytest.mark.parametrize("build,seed", PAYDOWN_RUNS, ids=[f"{b}-seed{s}" for b, s in PAYDOWN_RUNS])
def test_switch_paydown_sweep(build, seed):
    run_top("SwitchPaydownSweep", build, "switch_tests", seed=seed)


@pytest.mark.parametrize("build,seed", PAYDOWN_RUNS, ids=[f"{b}-seed{s}" for b, s in PAYDOWN_RUNS])
def test_switch_paydown_low_limit_sweep(build, seed):
    run_top("SwitchPaydownLowLimitSweep", build, "switch_tests", seed=seed)
