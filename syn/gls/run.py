"""Gate-level check of the small build's synthesized netlist (make gls)."""

import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
os.environ["YDM_COVERAGE"] = "0"

import common.ydm_runner as ydm_runner  # noqa: E402

CELLS = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
PACKAGE = ROOT / "rtl" / "pkg" / "ydm_pkg.sv"


def models():
    cells = sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    macros = sorted((ROOT / "rtl" / "prim" / "asap7").glob("fakeregfile_*.sv"))
    return cells + macros


def top_test(netlist):
    # the wrapper sets the build's parameters, which the netlist no longer has
    ydm_runner.run(
        "gls_small", "ydm_tb", "gls_tests",
        sources=[PACKAGE, netlist, *models(), ROOT / "dv" / "tb" / "ydm_tb.sv"],
        parameters=ydm_runner.SMALL, testcase="NetlistInitTraffic", seed=1,
        extra_build_args=[str(ROOT / "dv" / "tb" / "ydm_tb.vlt"), "-Wno-PINNOTFOUND"],
        test_dir=HERE, extra_env={"YDM_TB_BUILD": "small", "YDM_TB_SEED": "1"},
        public_all=False, make_jobs=os.environ.get("YDM_JOBS", "2"),
    )


def x_start(netlist):
    build = ROOT / "build" / "gls"
    build.mkdir(parents=True, exist_ok=True)
    image = build / "x_start.vvp"
    subprocess.run(["iverilog", "-g2012", "-o", str(image), "-s", "ydm_gls_x", str(PACKAGE),
                    str(netlist), *map(str, models()), str(HERE / "ydm_gls_x.sv")],
                   check=True)
    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    print(run.stdout, run.stderr, sep="")
    if run.returncode != 0 or "control outputs known" not in run.stdout:
        sys.exit("start from X failed")


def main():
    netlist = Path(sys.argv[1]).resolve()
    for name, check in (("start from X on Icarus", x_start),
                        ("top-level test on Verilator", top_test)):
        start = time.monotonic()
        check(netlist)
        print(f"{name}: passed in {time.monotonic() - start:.0f} s")


if __name__ == "__main__":
    main()
