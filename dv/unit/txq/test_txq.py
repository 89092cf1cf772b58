"""Unit tests of the transaction queues and hazard tracker."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.ydm_runner import RTL, run  # noqa: E402

SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "prim/ydm_age_matrix.sv",
    "chan/ydm_txq_rowhit.sv",
    "chan/ydm_txq_rd.sv",
    "chan/ydm_txq_wr.sv",
    "chan/ydm_txq_urg.sv",
    "chan/ydm_ecc_cache_window.sv",
    "chan/ydm_txq_ins.sv",
    "chan/ydm_txq.sv",
)] + [HERE / "tb_txq.sv"]


@pytest.mark.parametrize("rdq_depth, wrq_depth", [(4, 4), (32, 24)], ids=["formal_size", "small"])
def test_txq(rdq_depth, wrq_depth):
    run(f"txq_{rdq_depth}x{wrq_depth}", "tb_txq", "txq_tb", sources=SOURCES,
        parameters={"RDQ_DEPTH": rdq_depth, "WRQ_DEPTH": wrq_depth}, test_dir=HERE)


def test_txq_ecc():
    run("txq_ecc_32x24", "tb_txq", "txq_ecc_tests", sources=SOURCES,
        parameters={"RDQ_DEPTH": 32, "WRQ_DEPTH": 24}, test_dir=HERE)


def test_txq_fill():
    run("txq_fill_32x24", "tb_txq", "txq_fill_tests", sources=SOURCES,
        parameters={"RDQ_DEPTH": 32, "WRQ_DEPTH": 24, "FILLS": 1}, test_dir=HERE)
