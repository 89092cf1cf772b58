"""Build and run one cocotb test module on Verilator with the project's RTL."""

import os
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("YDM_RTL", ROOT / "rtl"))
BUILD = Path(os.environ.get("YDM_BUILD", ROOT / "build")) / "sim"

COVER = ROOT / "dv" / "cover"

LARGE = {"NUM_CHANNELS": 4, "NUM_PORTS": 6, "RDQ_DEPTH": 64, "WRQ_DEPTH": 48}
SMALL = {"NUM_CHANNELS": 1, "NUM_PORTS": 2, "RDQ_DEPTH": 32, "WRQ_DEPTH": 24}


class _Verilator(Verilator):
    """Verilator, optionally without --public-flat-rw.

    Making every signal public slows the C++ build of the full controller several times over.
    Top-level tests therefore keep only the ports visible, and the few signals that a testbench
    reads inside the design are made public by dv/common/ydm_public.vlt.
    """

    public_all = True

    def _build_command(self):
        commands = super()._build_command()
        if not self.public_all:
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
            commands[0].insert(1, str(Path(__file__).resolve().parent / "ydm_public.vlt"))
        return commands


def rtl_files(file_list=RTL / "ydm_files.f"):
    files = []
    for line in file_list.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("+", "-", "//")):
            continue
        files.append(RTL / line)
    return files


def coverage_on():
    return os.environ.get("YDM_COVERAGE", "1") != "0"


def cover_binds(sources):
    """Cover-point binds of the modules built, for a coverage build."""
    if not coverage_on():
        return []
    names = {Path(source).name for source in sources}
    return [bind for bind in sorted(COVER.glob("*_cover.sv"))
            if bind.name.replace("_cover.sv", ".sv") in names]


def run(name, toplevel, module, sources=None, parameters=None, defines=None,
        testcase=None, seed=1, extra_build_args=(), test_dir=None, extra_env=None,
        public_all=True):
    """Build `toplevel` into build/sim/<name> and run cocotb test module `module`.

    Fails (assertion) unless at least one test ran and none failed.
    """
    runner = _Verilator()
    runner.public_all = public_all
    build_dir = BUILD / name
    srcs = list(sources) if sources is not None else rtl_files()
    srcs += cover_binds(srcs)
    build_args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-O2",
        str(RTL / "lint" / "ydm.vlt"),
        *(["--coverage-line", "--coverage-user"] if coverage_on() else []),
        *extra_build_args,
    ]
    runner.build(
        sources=srcs,
        includes=[RTL / "include"],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=build_args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(Path(test_dir or ".").resolve()),
                                          os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=build_dir / (testcase or "all"),
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
    )
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"{name}: no test ran"
    assert num_failed == 0, f"{name}: {num_failed} of {num_tests} failed"
