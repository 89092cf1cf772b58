"""Unit tests of the ECC cache."""

from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "prim/ydm_age_matrix.sv",
    "prim/ydm_ram_1r1w.sv",
    "chan/ydm_ecc_cache_window.sv",
    "chan/ydm_ecc_cache.sv",
)] + [HERE / "tb_ecc_cache.sv"]


def test_ecc_cache():
    run("ecc_cache", "tb_ecc_cache", "ecc_cache_tb", sources=SOURCES, test_dir=HERE)
