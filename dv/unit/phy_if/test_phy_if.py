"""Unit test of the PHY interface and the timing engine with late read data."""

from pathlib import Path

from common.ydm_runner import RTL, run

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
)] + [HERE / "tb_phy_if.sv"]


def test_phy_if():
    run("phy_if", "tb_phy_if", "phy_if_tests", sources=SOURCES, test_dir=HERE)
