"""Unit tests of the partial-word datapath of inline ECC."""

from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "pkg/ydm_ecc_pkg.sv",
    "prim/ydm_fifo.sv",
    "prim/ydm_rr_arb.sv",
    "prim/ydm_ram_1r1w.sv",
    "chan/ydm_ecc_enc.sv",
    "chan/ydm_wrdata.sv",
    "chan/ydm_rdret.sv",
    "chan/ydm_ecc_merge.sv",
)] + [HERE / "tb_ecc_merge.sv"]


def test_ecc_merge():
    run("ecc_merge", "tb_ecc_merge", "ecc_merge_tests", sources=SOURCES, test_dir=HERE)
