"""Unit tests of the read queue's ECC state with the ECC cache."""

from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "prim/ydm_age_matrix.sv",
    "prim/ydm_ram_1r1w.sv",
    "chan/ydm_txq_rowhit.sv",
    "chan/ydm_txq_rd.sv",
    "chan/ydm_txq_wr.sv",
    "chan/ydm_txq_urg.sv",
    "chan/ydm_ecc_cache_window.sv",
    "chan/ydm_txq_ins.sv",
    "chan/ydm_txq.sv",
    "chan/ydm_ecc_cache.sv",
    "chan/ydm_ecc_read.sv",
)] + [HERE / "tb_ecc_rdq.sv"]


def test_ecc_rdq():
    run("ecc_rdq", "tb_ecc_rdq", "ecc_rdq_tb", sources=SOURCES, test_dir=HERE,
        parameters={"RDQ_DEPTH": 16, "WRQ_DEPTH": 4})
