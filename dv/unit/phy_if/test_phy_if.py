"""Unit tests of the PHY interface: the timing engine with late read data, and the update
arbiter with the sequencer and the issue stage."""

from pathlib import Path

import pytest

from common.ydm_runner import BUILD, RTL, DesignAssertionFailed, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "pkg/ydm_ecc_pkg.sv",
    "prim/ydm_fifo.sv",
    "prim/ydm_fifo_head.sv",
    "chan/ydm_timing_pkg.sv",
    "chan/ydm_timing_cnt.sv",
    "chan/ydm_timing_bank.sv",
    "chan/ydm_timing.sv",
    "chan/ydm_ecc_dec.sv",
    "chan/ydm_ecc_read_check.sv",
    "chan/ydm_phy_if.sv",
)]
UPDATE_SOURCES = SOURCES + [RTL / name for name in (
    "prim/ydm_rr_arb.sv",
    "chan/ydm_seq.sv",
    "chan/ydm_sched_issue.sv",
)] + [HERE / "tb_phy_upd.sv"]


def test_phy_if():
    run("phy_if", "tb_phy_if", "phy_if_tests", sources=SOURCES + [HERE / "tb_phy_if.sv"],
        test_dir=HERE)


def test_phy_update():
    run("phy_upd", "tb_phy_upd", "phy_upd_tests", sources=UPDATE_SOURCES, test_dir=HERE)


@pytest.mark.parametrize("testcase", ["planted_overrun", "planted_overrun_refresh"])
def test_phy_update_overrun(testcase):
    """upd_window_a stops a hold that the bench keeps busy, exactly one cycle after the window
    that the test computes, which the test's log line marks."""
    with pytest.raises(DesignAssertionFailed) as stopped:
        run("phy_upd", "tb_phy_upd", "phy_upd_tests", sources=UPDATE_SOURCES, test_dir=HERE,
            testcase=testcase)
    assert stopped.value.names == ["upd_window_a"]
    log = BUILD / "phy_upd" / testcase / f"test_phy_update_overrun[{testcase}].log"
    assert "update window ended at cycle" in log.read_text(errors="replace"), \
        "upd_window_a fired before the window ended"
