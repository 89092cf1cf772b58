from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent

SOURCES = [RTL / "pkg" / "ydm_pkg.sv", RTL / "chan" / "ydm_seq.sv", RTL / "regs" / "ydm_opctl.sv",
           HERE / "tb_seq.sv"]


def test_seq():
    run("seq", "tb_seq", "seq_tb", sources=SOURCES, test_dir=HERE)
