"""Unit test of the zero fill stream at initialization."""

from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "prim/ydm_rr_arb.sv",
    "chan/ydm_port_arb.sv",
    "chan/ydm_ecc_zero.sv",
)] + [HERE / "tb_ecc_zero.sv"]


def test_ecc_zero():
    run("ecc_zero", "tb_ecc_zero", "ecc_zero_tests", sources=SOURCES, test_dir=HERE)
