from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent

SOURCES = [RTL / "pkg" / "ydm_pkg.sv", RTL / "chan" / "ydm_refresh.sv", HERE / "tb_refresh.sv"]


def test_refresh():
    run("refresh", "tb_refresh", "refresh_tb", sources=SOURCES, test_dir=HERE)
