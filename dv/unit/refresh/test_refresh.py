from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent

SOURCES = [RTL / "pkg" / "ydm_pkg.sv", RTL / "chan" / "ydm_refresh_credit.sv",
           RTL / "chan" / "ydm_refresh.sv", HERE / "tb_refresh.sv"]


# a case that runs as its own item, so that it can fail alone
PULL_IN_AFTER_INIT = "refresh_pull_in_after_init"


def test_refresh():
    run("refresh", "tb_refresh", "refresh_tb", sources=SOURCES, test_dir=HERE,
        extra_env={"COCOTB_TEST_FILTER": rf"^(?!.*{PULL_IN_AFTER_INIT}).*$"})


def test_refresh_pull_in_after_init():
    run("refresh", "tb_refresh", "refresh_tb", sources=SOURCES, test_dir=HERE,
        testcase=PULL_IN_AFTER_INIT)
