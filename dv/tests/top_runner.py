"""Runs top-level cocotb tests on a testbench build that every test of that build shares.

The wrapper build is compiled once per file list and parameter set. Parallel pytest workers
wait on a lock while one of them compiles, and later runs reuse the build while its sources
are unchanged.
"""

import fcntl
import hashlib
import os
from contextlib import contextmanager
from pathlib import Path

import common.ydm_runner as ydm_runner

ROOT = Path(__file__).resolve().parents[2]
WRAPPER = ROOT / "dv" / "tb" / "ydm_tb.sv"
WRAPPER_CONFIG = ROOT / "dv" / "tb" / "ydm_tb.vlt"
BUILD_PARAMETERS = {"small": ydm_runner.SMALL, "large": ydm_runner.LARGE}


@contextmanager
def _locked(path):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def _digest(kwargs):
    files = [Path(source) for source in kwargs.get("sources", [])]
    for include in kwargs.get("includes", []):
        files += sorted(Path(include).rglob("*"))
    files += [Path(arg) for arg in kwargs.get("build_args", []) if str(arg).endswith(".vlt")]
    files.append(ROOT / "dv" / "common" / "ydm_public.vlt")
    digest = hashlib.sha256()
    for path in files:
        if path.is_file():
            digest.update(str(path).encode())
            digest.update(path.read_bytes())
    for key in ("hdl_toplevel", "parameters", "defines", "build_args", "includes"):
        digest.update(repr(kwargs.get(key)).encode())
    return digest.hexdigest()


class _SharedVerilator(ydm_runner._Verilator):
    up_to_date = False

    def build(self, **kwargs):
        build_dir = Path(kwargs["build_dir"])
        stamp = build_dir / "ydm_build.sha256"
        with _locked(build_dir.parent / f"{build_dir.name}.lock"):
            digest = _digest(kwargs)
            binary = build_dir / kwargs["hdl_toplevel"]
            self.up_to_date = stamp.exists() and stamp.read_text() == digest and binary.exists()
            super().build(**kwargs)
            stamp.write_text(digest)

    def _build_command(self):
        # an up-to-date build still goes through build() for the runner's own settings
        if self.up_to_date:
            return []
        commands = super()._build_command()
        make = commands[-1]
        if make and make[0] == "make" and "-j" in make:
            make[make.index("-j") + 1] = os.environ.get("YDM_JOBS", str(os.cpu_count() or 4))
        return commands


def run_top(test, build, module, seed=None):
    """Run cocotb test `test` of module `module` (under dv/tests) on the `build` wrapper,
    with seed 1 on the small build and 2 on the large build unless the test gives one.

    YDM_TOP_SEED in the environment replaces the test's seed, to reproduce or explore."""
    if seed is None:
        seed = 1 if build == "small" else 2
    seed = int(os.environ.get("YDM_TOP_SEED", seed))
    plain = ydm_runner._Verilator
    ydm_runner._Verilator = _SharedVerilator
    try:
        ydm_runner.run(
            f"top_{build}", "ydm_tb", module,
            sources=ydm_runner.rtl_files() + [WRAPPER],
            parameters=BUILD_PARAMETERS[build],
            testcase=test, seed=seed, extra_build_args=[str(WRAPPER_CONFIG)],
            test_dir=Path(__file__).resolve().parent,
            extra_env={"YDM_TB_BUILD": build, "YDM_TB_SEED": str(seed)},
            public_all=False,
        )
    finally:
        ydm_runner._Verilator = plain
