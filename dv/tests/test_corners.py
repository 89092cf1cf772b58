import pytest

from top_runner import run_top

SWITCH_STEPS = {"drain": "Drain", "precharge": "Precharge", "mode_registers": "ModeRegisters",
                "frequency": "Frequency", "load": "Load"}


def test_partial_masked_read():
    run_top("PartialMaskedRead", "small", "corner_tests")


def test_refresh_meets_row_hits():
    run_top("RefreshMeetsRowHits", "small", "corner_tests")


@pytest.mark.parametrize("step", list(SWITCH_STEPS))
def test_update_mid_switch(step):
    run_top(f"UpdateMidSwitch{SWITCH_STEPS[step]}", "small", "corner_tests")


@pytest.mark.parametrize("step", list(SWITCH_STEPS))
def test_update_mid_switch_large(step):
    run_top(f"UpdateMidSwitch{SWITCH_STEPS[step]}", "large", "corner_tests")


@pytest.mark.parametrize("build", ["small", "large"])
def test_reset_half_accepted(build):
    run_top("ResetHalfAccepted", build, "corner_tests")
