import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests"))

from top_runner import run_top  # noqa: E402


def test_phy_bringup():
    run_top(None, "small", "model.phy_bringup_tests")
