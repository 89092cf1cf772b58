"""Unit tests of the register block and the per-channel counters."""

import os
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.ydm_regmap import TSET_LAYOUT, RegMap  # noqa: E402
from common.ydm_runner import BUILD, LARGE, ROOT, RTL, SMALL, run  # noqa: E402


def run_regs(name, build):
    os.environ["YDM_REGS_BUILD"] = ",".join(
        str(build[k]) for k in ("NUM_CHANNELS", "NUM_PORTS", "RDQ_DEPTH", "WRQ_DEPTH"))
    run(name, "ydm_regs", "regs_tb",
        sources=[RTL / "pkg/ydm_pkg.sv", RTL / "regs/ydm_regs_pkg.sv", RTL / "regs/ydm_regs.sv"],
        parameters=build, test_dir=HERE)


def test_regs_large():
    run_regs("regs_large", LARGE)


def test_regs_small():
    run_regs("regs_small", SMALL)


def test_counters():
    run("regs_counters", "ydm_counters", "counters_tb",
        sources=[RTL / "pkg/ydm_pkg.sv", RTL / "chan/ydm_counters.sv"],
        parameters={"RDQ_DEPTH": 64, "WRQ_DEPTH": 48}, test_dir=HERE)


def header_expression(name):
    """C expression of the header for a register of the register map."""
    for pattern, form in ((r"CHAN_STATUS(\d)", "YDM_CHAN_STATUS({0})"),
                          (r"TSET(\d)_(\d)", "YDM_TSET({0}, {1})"),
                          (r"PORT(\d)", "YDM_PORT({0})"),
                          (r"SEQ_TABLE(\d+)", "YDM_SEQ_TABLE({0})"),
                          (r"CNT(\d)_(\w+)", "YDM_CNT({0}, YDM_CNT_{1})"),
                          (r"ECC_LOG_ADDR(\d)", "YDM_ECC_LOG_ADDR({0})"),
                          (r"ECC_LOG_INFO(\d)", "YDM_ECC_LOG_INFO({0})"),
                          (r"ECC_CNT(\d)_(\w+)", "YDM_ECC_CNT({0}, YDM_ECC_CNT_{1})")):
        match = re.fullmatch(pattern, name)
        if match:
            return form.format(*match.groups())
    return f"YDM_{name}"


def test_header():
    """The C header agrees with the register map on every offset and timing field."""
    regmap = RegMap()
    checks = [(header_expression(r.name), r.offset) for r in regmap]
    for w, layout in enumerate(TSET_LAYOUT):
        for name, lsb, width, _ in layout:
            macro = f"YDM_TSET_{name.upper()}"
            checks += [(f"{macro}_WORD", w), (f"{macro}_SHIFT", lsb),
                       (f"{macro}_MASK", ((1 << width) - 1) << lsb)]
    lines = ['#include <stdio.h>', '#include "ydm_regs.h"', "int main(void) {"]
    lines += [f'  printf("%lu\\n", (unsigned long)({expr}));' for expr, _ in checks]
    lines += ["  return 0;", "}"]
    build = BUILD / "regs_header"
    build.mkdir(parents=True, exist_ok=True)
    (build / "check.c").write_text("\n".join(lines) + "\n")
    subprocess.run(["cc", "-Wall", "-Werror", "-I", str(ROOT / "sw" / "include"), "-o",
                    str(build / "check"), str(build / "check.c")], check=True)
    out = subprocess.run([str(build / "check")], check=True, capture_output=True, text=True)
    values = [int(v) for v in out.stdout.split()]
    assert len(values) == len(checks)
    for (expr, expected), value in zip(checks, values):
        assert value == expected, f"{expr} is {value:#x}, expected {expected:#x}"
