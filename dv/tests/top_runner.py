"""Runs top-level cocotb tests on the testbench build that every test of that build shares."""

import os
from pathlib import Path

import common.ydm_runner as ydm_runner

ROOT = Path(__file__).resolve().parents[2]
WRAPPER = ROOT / "dv" / "tb" / "ydm_tb.sv"
WRAPPER_CONFIG = ROOT / "dv" / "tb" / "ydm_tb.vlt"
BUILD_PARAMETERS = {"small": ydm_runner.SMALL, "large": ydm_runner.LARGE}


def run_top(test, build, module, seed=None):
    """Run cocotb test `test` of module `module` (under dv/tests) on the `build` wrapper,
    with seed 1 on the small build and 2 on the large build unless the test gives one.

    YDM_TOP_SEED in the environment replaces the test's seed, to reproduce or explore."""
    if seed is None:
        seed = 1 if build == "small" else 2
    seed = int(os.environ.get("YDM_TOP_SEED", seed))
    ydm_runner.run(
        f"top_{build}", "ydm_tb", module,
        sources=ydm_runner.rtl_files() + [WRAPPER],
        parameters=BUILD_PARAMETERS[build],
        testcase=test, seed=seed, extra_build_args=[str(WRAPPER_CONFIG)],
        test_dir=Path(__file__).resolve().parent,
        extra_env={"YDM_TB_BUILD": build, "YDM_TB_SEED": str(seed)},
        public_all=False,
        make_jobs=os.environ.get("YDM_JOBS", str(os.cpu_count() or 4)),
    )
