import os
import re
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))

from common.ydm_runner import DesignAssertionFailed, SimulationFailed, TargetMissed  # noqa: E402

KNOWN_ISSUES = DV.parent / "doc" / "known_issues.rst"


class ExpectedFailure(Exception):
    """The failure that a test's line in the known-issues list states, and no other."""


def target_missed(error):
    return isinstance(error, TargetMissed)


def assertion_stop(name):
    def accepts(error):
        return isinstance(error, DesignAssertionFailed) and error.names == [name]
    return accepts


def check_failed(text):
    def accepts(error):
        return (isinstance(error, SimulationFailed) and "assertions" not in str(error)
                and text in str(error))
    return accepts


# the one failure that each test of the "Failing tests" section may show
EXPECTED = {
    "test_target_idle_latency": target_missed,
    "test_target_random": target_missed,
    "test_switch_hold_paydown": target_missed,
    "test_refresh_rounds_fallback_off": check_failed("refresh debt"),
    "test_refresh_rounds_long_holds": check_failed("refresh debt"),
    "test_refresh_derate_fall_limit36": check_failed("no ACT, RD or WR between the REFPB"),
    "test_power_hold_probe_pde_at_limit": check_failed("refresh debt"),
    "test_power_hold_probe_repaid_per_bank": check_failed("refresh debt"),
    "test_power_hold_probe_repaid_all_bank": check_failed("refresh debt"),
}
EXPECTED_KEY = pytest.StashKey()

# repeats of CI tests at other seeds, points or builds, run by make sweep (YDM_SWEEP=1) and left
# out of make test
SWEEP_ONLY = {
    "test_progress_sweep[small-point0-seed8]",
    "test_progress_sweep[small-point3-seed6]",
    "test_progress_sweep[large-point1-seed9]",
    "test_progress_sweep[large-point3-seed11]",
    "test_refresh_limit_per_bank[large]",
    *(f"test_{name}_drawn[small-{seed}]"
      for name in ("refresh_rounds", "refresh_derate_fall", "kept_row_bound",
                   "ecc_whole_after_partial")
      for seed in range(11, 41)),
    *(f"test_{name}_drawn[large-{seed}]"
      for name in ("refresh_rounds", "refresh_derate_fall", "ecc_whole_after_partial")
      for seed in range(41, 44)),
    *(f"test_power_hold_probe_drawn[small-{seed}]" for seed in range(101, 161)),
}

# seed sweeps of random switch variants, run by make sweep with every parameter set
SWEEP_ONLY_FUNCTIONS = {
    "test_switch_delay_sweep",
    "test_switch_timing_sweep",
    "test_phy_read_delay_power_sweep",
    "test_switch_paydown_sweep",
    "test_switch_paydown_low_limit_sweep",
}


def _sweep_only(item):
    return item.name in SWEEP_ONLY or getattr(item, "originalname", None) in SWEEP_ONLY_FUNCTIONS


def _known_failures():
    """Tests named in the "Failing tests" section of doc/known_issues.rst, with their line id."""
    text = KNOWN_ISSUES.read_text()
    section = text.split("Failing tests\n-------------", 1)
    if len(section) < 2:
        return {}
    body = re.split(r"\n[^\n]+\n-{4,}\n", section[1], maxsplit=1)[0]
    found = {}
    for issue, tests in re.findall(r"\* - (K\d+)\n\s+- ((?:``test_[^`]+``(?:, )?)+)", body):
        for test in re.findall(r"``(test_[^`]+)``", tests):
            found[test] = issue
    return found


def _select_sweep(config, items):
    sweep = os.environ.get("YDM_SWEEP") == "1"
    kept = [item for item in items if _sweep_only(item) == sweep]
    if len(kept) < len(items):
        config.hook.pytest_deselected(items=[item for item in items if item not in kept])
        items[:] = kept


def pytest_collection_modifyitems(config, items):
    _select_sweep(config, items)
    known = _known_failures()
    unstated = sorted(set(known) - set(EXPECTED))
    if unstated:
        raise pytest.UsageError(f"{', '.join(unstated)} listed as failing in "
                                f"doc/known_issues.rst with no expected failure in dv/conftest.py")
    for item in items:
        issue = known.get(item.name)
        if issue:
            item.stash[EXPECTED_KEY] = (issue, EXPECTED[item.name])
            reason = f"known issue {issue} in doc/known_issues.rst"
            item.add_marker(pytest.mark.xfail(raises=ExpectedFailure, strict=True, reason=reason))


@pytest.hookimpl(wrapper=True)
def pytest_runtest_call(item):
    expected = item.stash.get(EXPECTED_KEY, None)
    try:
        return (yield)
    except Exception as error:
        if expected is not None and expected[1](error):
            raise ExpectedFailure(f"{expected[0]}: {error}") from error
        raise
