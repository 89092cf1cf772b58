"""Unit tests of the read side of inline ECC."""

from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "pkg/ydm_ecc_pkg.sv",
    "prim/ydm_fifo.sv",
    "prim/ydm_fifo_head.sv",
    "prim/ydm_age_matrix.sv",
    "prim/ydm_ram_1r1w.sv",
    "chan/ydm_ecc_cache.sv",
    "chan/ydm_ecc_read.sv",
    "chan/ydm_ecc_dec.sv",
    "chan/ydm_ecc_read_check.sv",
    "chan/ydm_ecc_counters.sv",
    "chan/ydm_phy_if.sv",
)] + [HERE / "tb_ecc_read.sv"]


def test_ecc_read():
    run("ecc_read", "tb_ecc_read", "ecc_read_tests", sources=SOURCES, test_dir=HERE)
