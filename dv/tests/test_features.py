from top_runner import run_top


def test_refresh_before_init():
    run_top("RefreshBeforeInit", "small", "feature_tests")


def test_temp_derating():
    run_top("TempDerating", "small", "feature_tests")


def test_periodic_calibration():
    run_top("PeriodicCalibration", "small", "feature_tests")


def test_points_traffic():
    run_top("PointsTraffic", "small", "feature_tests")


def test_switch_storm():
    run_top("SwitchStorm", "large", "feature_tests")


def test_power_idle_refresh():
    run_top("PowerIdleRefresh", "small", "feature_tests")


def test_switch_in_self_refresh():
    run_top("SwitchInSelfRefresh", "large", "feature_tests")
