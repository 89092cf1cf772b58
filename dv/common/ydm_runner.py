"""Build and run one cocotb test module on Verilator with the project's RTL."""

import fcntl
import hashlib
import os
import re
import shutil
import sys
from contextlib import contextmanager
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import Verilator

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("YDM_RTL", ROOT / "rtl"))
BUILD = Path(os.environ.get("YDM_BUILD", ROOT / "build")) / "sim"

COVER = ROOT / "dv" / "cover"
PUBLIC_CONFIG = Path(__file__).resolve().parent / "ydm_public.vlt"
CCACHE = Path(os.environ.get("CCACHE_DIR", ROOT / "build" / "ccache"))

# Constructors and coverage registration run once, so they are compiled without optimization.
# -O1 compiles the evaluation code in about 80% of the time of -Os, and the tests run as fast.
MAKE_OPTIONS = ["OPT_SLOW=-O0", "OPT_FAST=-O1"]

# Verilator's report of a failed concurrent assertion, which stops the simulation
ASSERTION_FAILED = re.compile(r"%Error: \S+:\d+: Assertion failed in (\S+?):")

LARGE = {"NUM_CHANNELS": 4, "NUM_PORTS": 6, "RDQ_DEPTH": 64, "WRQ_DEPTH": 48}
SMALL = {"NUM_CHANNELS": 1, "NUM_PORTS": 2, "RDQ_DEPTH": 32, "WRQ_DEPTH": 24}


class TargetMissed(AssertionError):
    """A measured figure missed the requirement's target. A test raises it only at the
    comparison with the target, after every other check of the test has passed."""


class DesignAssertionFailed(AssertionError):
    """The simulation was stopped by concurrent assertions of the RTL, named in `names`."""

    def __init__(self, message, names):
        super().__init__(message)
        self.names = names


class SimulationFailed(AssertionError):
    """A cocotb test failed, or the simulation ended without results."""


@contextmanager
def _locked(path):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def _digest(kwargs, options):
    files = [Path(source) for source in kwargs.get("sources", [])]
    for include in kwargs.get("includes", []):
        files += sorted(Path(include).rglob("*"))
    files += [Path(arg) for arg in kwargs.get("build_args", []) if str(arg).endswith(".vlt")]
    files.append(PUBLIC_CONFIG)
    digest = hashlib.sha256()
    for path in files:
        if path.is_file():
            digest.update(str(path).encode())
            digest.update(path.read_bytes())
    for key in ("hdl_toplevel", "parameters", "defines", "build_args", "includes"):
        digest.update(repr(kwargs.get(key)).encode())
    digest.update(repr(options).encode())
    return digest.hexdigest()


class _Verilator(Verilator):
    """Verilator with builds shared by name, optionally without --public-flat-rw.

    A build directory is compiled once for its sources and options. Parallel pytest workers
    wait on a lock while one of them compiles, and later runs reuse the build while its sources
    are unchanged.

    Making every signal public slows the C++ build of the full controller several times over.
    Top-level tests therefore keep only the ports visible, and the few signals that a testbench
    reads inside the design are made public by dv/common/ydm_public.vlt.
    """

    public_all = True
    make_jobs = None
    up_to_date = False

    def build(self, **kwargs):
        build_dir = Path(kwargs["build_dir"])
        stamp = build_dir / "ydm_build.sha256"
        with _locked(build_dir.parent / f"{build_dir.name}.lock"):
            digest = _digest(kwargs, (self.public_all, MAKE_OPTIONS))
            binary = build_dir / kwargs["hdl_toplevel"]
            self.up_to_date = stamp.exists() and stamp.read_text() == digest and binary.exists()
            if not self.up_to_date:
                stamp.unlink(missing_ok=True)
            super().build(**kwargs)
            stamp.write_text(digest)

    def _build_command(self):
        # an up-to-date build still goes through build() for the runner's own settings
        if self.up_to_date:
            return []
        commands = super()._build_command()
        make = commands[-1]
        make += MAKE_OPTIONS
        if self.make_jobs and "-j" in make:
            make[make.index("-j") + 1] = str(self.make_jobs)
        if shutil.which("ccache"):
            make += ["OBJCACHE=ccache", f"CCACHE_DIR={CCACHE}"]
        if not self.public_all:
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
            commands[0].insert(1, str(PUBLIC_CONFIG))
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
        public_all=True, make_jobs=None):
    """Build `toplevel` into build/sim/<name>, unless that build is up to date, and run cocotb
    test module `module`.

    Fails unless at least one test ran and none failed. The simulator's output is kept in
    <test>.log beside the results file and is also written to stdout.
    """
    runner = _Verilator()
    runner.public_all = public_all
    runner.make_jobs = make_jobs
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
        # the compile time of a C++ function grows much faster than its length
        "--output-split-cfuncs", "300",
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
    run_dir = build_dir / (testcase or "all")
    run_dir.mkdir(parents=True, exist_ok=True)
    label = _pytest_name() or name
    results = run_dir / f"{label}.result.xml"
    log = run_dir / f"{label}.log"
    results.unlink(missing_ok=True)
    failure = None
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            test_dir=run_dir,
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env=env,
            results_xml=str(results.resolve()),
            log_file=log,
        )
    except (SystemExit, RuntimeError) as error:
        # the runner exits on a failed test and raises on a simulator that stops
        failure = error
    finally:
        if log.is_file():
            sys.stdout.write(log.read_text(errors="replace"))
            sys.stdout.flush()
    _judge(name, results, log, failure)


def _pytest_name():
    current = os.environ.get("PYTEST_CURRENT_TEST", "")
    return current.rsplit(":", 1)[-1].split(" ", 1)[0] if current else None


def _judge(name, results, log, failure):
    """Raise the exception that describes a failed run: TargetMissed when the only failure is
    a test's comparison with a target, DesignAssertionFailed when RTL assertions stopped the
    simulation, and SimulationFailed otherwise."""
    text = log.read_text(errors="replace") if log.is_file() else ""
    names = sorted({path.rsplit(".", 1)[-1] for path in ASSERTION_FAILED.findall(text)})
    if not results.is_file():
        raise SimulationFailed(f"{name}: the simulation ended without a results file "
                               f"({failure!r})")
    tests = 0
    failed = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        tests += 1
        for element in list(case.findall("failure")) + list(case.findall("error")):
            failed.append((case.get("name"), element.get("type") or element.tag,
                           element.get("message") or ""))
    if tests == 0:
        raise SimulationFailed(f"{name}: no test ran")
    summary = "; ".join(f"{case} failed with {kind}: {message}"
                        for case, kind, message in failed)
    if names and all(kind == "SimFailure" for _, kind, _ in failed):
        raise DesignAssertionFailed(f"{name}: assertions {', '.join(names)} stopped the "
                                    f"simulation; {summary}", names)
    if failed and all(kind == TargetMissed.__name__ for _, kind, _ in failed):
        raise TargetMissed(f"{name}: {summary}")
    if failed:
        fired = f", assertions {', '.join(names)} fired" if names else ""
        raise SimulationFailed(f"{name}: {len(failed)} of {tests} failed{fired}; {summary}")
    if failure is not None:
        raise SimulationFailed(f"{name}: the simulator failed ({failure!r}) after every test "
                               f"passed")
