import pytest

from top_runner import run_top

BUILDS = ["small", "large"]


def test_refresh_before_init():
    run_top("RefreshBeforeInit", "small", "feature_tests")


def test_temp_derating():
    run_top("TempDerating", "small", "feature_tests")


def test_periodic_calibration():
    run_top("PeriodicCalibration", "small", "feature_tests")


def test_points_traffic():
    run_top("PointsTraffic", "small", "feature_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_switch_storm(build):
    run_top("SwitchStorm", build, "feature_tests")


def test_power_idle_refresh():
    run_top("PowerIdleRefresh", "small", "feature_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_switch_in_self_refresh(build):
    run_top("SwitchInSelfRefresh", build, "feature_tests")


def test_shadow_timing_sets():
    run_top("ShadowTimingSets", "small", "feature_tests")


@pytest.mark.parametrize("build", BUILDS)
def test_switch_storm_hold(build):
    run_top("SwitchStormHold", build, "feature_tests")
