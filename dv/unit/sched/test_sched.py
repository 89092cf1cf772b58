"""Scheduler and timing engine unit tests on Verilator."""

import subprocess

from pathlib import Path

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
SOURCES = [RTL / name for name in (
    "pkg/ydm_pkg.sv", "prim/ydm_rr_arb.sv", "chan/ydm_sched_pick.sv", "chan/ydm_sched_ready.sv",
    "chan/ydm_sched_mode.sv", "chan/ydm_sched_page.sv", "chan/ydm_sched_select.sv",
    "chan/ydm_sched_issue.sv", "chan/ydm_sched_progress.sv",
    "chan/ydm_sched.sv",
    "chan/ydm_timing_pkg.sv", "chan/ydm_timing_cnt.sv", "chan/ydm_timing_bank.sv",
    "chan/ydm_timing.sv")] + [HERE / "ydm_sched_tb.sv"]


# cases at 4 beats per cycle that run as their own item, so that one can fail alone
SLOW_BURSTS = ("mode_blips_close_no_fresh_row", "read_and_write_rows_in_one_bank_slow_bursts")
ACTIVATE_SHARE = "random_traffic_activate_share"
BATCH_AGAINST_READ = ("dr16_batch_against_oldest_read", "dr16_batch_against_oldest_read_deep")


def test_sched():
    others = "|".join(SLOW_BURSTS + BATCH_AGAINST_READ + (ACTIVATE_SHARE,))
    run("sched", "ydm_sched_tb", ["sched_tests", "sched_page_tests", "sched_progress_tests",
                                   "sched_ecc_tests"],
        sources=SOURCES, test_dir=HERE,
        extra_env={"COCOTB_TEST_FILTER": rf"^(?!.*({others})).*$"})


def test_sched_slow_bursts():
    run("sched", "ydm_sched_tb", "sched_tests",
        sources=SOURCES, test_dir=HERE, testcase=",".join(SLOW_BURSTS))


def test_sched_batch_against_oldest_read():
    run("sched", "ydm_sched_tb", "sched_progress_tests",
        sources=SOURCES, test_dir=HERE, testcase=",".join(BATCH_AGAINST_READ))


def test_sched_activate_share():
    run("sched", "ydm_sched_tb", "sched_tests",
        sources=SOURCES, test_dir=HERE, testcase=ACTIVATE_SHARE)


def test_sched_formal_size():
    """The scheduler and timing engine elaborate at the formal size of 4 entries."""
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wall", f"-I{RTL / 'include'}", str(RTL / "lint" / "ydm.vlt"),
         *map(str, SOURCES), "--top-module", "ydm_sched_tb", "-GRDQ_DEPTH=4", "-GWRQ_DEPTH=4",
         "-Wno-UNUSEDPARAM"],
        capture_output=True, text=True, check=False)
    assert result.returncode == 0, result.stderr
