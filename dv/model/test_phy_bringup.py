from common.ydm_runner import SMALL, run


def test_phy_bringup():
    run("phy_bringup", "ydm_top", "model.phy_bringup_tests", parameters=SMALL)
