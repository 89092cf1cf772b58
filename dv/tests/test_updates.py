from top_runner import run_top


def test_retrain_in_power_down_open_rows():
    run_top("RetrainInPowerDownOpenRows", "small", "update_tests")


def test_update_in_power_down_closed():
    run_top("UpdateInPowerDownClosed", "small", "update_tests")


def test_update_refresh_at_request():
    run_top("RefreshAtRequest", "small", "update_tests")


def test_update_refresh_all_bank_at_request():
    run_top("RefreshAllBankAtRequest", "small", "update_tests")
