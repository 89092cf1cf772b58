"""Gate-level check of the small build's synthesized netlist (make gls)."""

import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
# the runner passes its own search path to the simulator's Python
sys.path[:0] = [str(ROOT / "dv"), str(HERE)]

from cocotb_tools.runner import Icarus, get_results  # noqa: E402

CELLS = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
PACKAGE = ROOT / "rtl" / "pkg" / "ydm_pkg.sv"
TESTS = ("NetlistInitTraffic", "NetlistEccTraffic")


def models():
    cells = sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    macros = sorted((ROOT / "rtl" / "prim" / "asap7").glob("fakeregfile_*.sv"))
    return cells + macros


def top_tests(netlist):
    # Verilator ran out of memory in its front end on this netlist, so the tests run on
    # Icarus through a wrapper of plain vectors
    build = ROOT / "build" / "gls" / "top"
    runner = Icarus()
    start = time.monotonic()
    runner.build(sources=[PACKAGE, netlist, *models(), HERE / "ydm_gls_tb.sv"],
                 hdl_toplevel="ydm_gls_tb", build_args=["-g2012"], build_dir=build,
                 timescale=("1ns", "1ps"))
    print(f"compile on Icarus: {time.monotonic() - start:.0f} s")

    failed = []
    for test in TESTS:
        start = time.monotonic()
        try:
            results = runner.test(test_module="gls_tests", hdl_toplevel="ydm_gls_tb",
                                  build_dir=build, test_dir=build / test, testcase=test,
                                  seed=1, extra_env={"YDM_TB_BUILD": "small",
                                                     "YDM_TB_SEED": "1"})
            tests, failures = get_results(results)
            passed = tests == 1 and not failures
        except RuntimeError as error:
            print(error)
            passed = False
        print(f"{test} on Icarus: {'passed' if passed else 'failed'} in "
              f"{time.monotonic() - start:.0f} s")
        if not passed:
            failed.append(test)
    if failed:
        sys.exit(f"{', '.join(failed)} failed or did not run")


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
    start = time.monotonic()
    x_start(netlist)
    print(f"start from X on Icarus: passed in {time.monotonic() - start:.0f} s")
    top_tests(netlist)


if __name__ == "__main__":
    main()
