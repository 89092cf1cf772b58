"""Unit test of the check byte store and the check WR payload of inline ECC."""

from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv",
    "pkg/ydm_ecc_pkg.sv",
    "chan/ydm_ecc_enc.sv",
    "chan/ydm_ecc_wcheck.sv",
)]


def test_ecc_wcheck():
    run("ecc_wcheck", "ydm_ecc_wcheck", "wcheck_tests", sources=SOURCES, test_dir=HERE,
        parameters={"WRQ_DEPTH": 8, "CHANNEL_INDEX": 1})
