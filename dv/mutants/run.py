"""Apply each mutant of table.csv to a copy of rtl/ and run the test named in its row.

A mutant is killed when its test fails. A mutant whose copy does not build is reported as
such, never as killed. Exit status is non-zero if any selected mutant survives or cannot run.
Usage: python3 dv/mutants/run.py [--units u1,u2] [--jobs N]
"""

import argparse
import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.csv"
WORK = ROOT / "build" / "mutants"


def apply(row, rtl):
    path = rtl / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved: take it only if its text is unique in the file
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return False
        index = found[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def builds(rtl):
    for build in ("large", "small"):
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             str(rtl / "lint" / "ydm.vlt"), "-F", str(rtl / f"ydm_{build}.f"),
             "--top-module", "ydm_top"],
            capture_output=True, text=True)
        if result.returncode != 0:
            return False
    return True


def run_one(row):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    if not apply(row, work / "rtl"):
        return row["id"], "line gone"
    if not builds(work / "rtl"):
        return row["id"], "does not build"
    env = dict(os.environ, YDM_RTL=str(work / "rtl"), YDM_BUILD=str(work / "build"))
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", row["test"]],
        cwd=ROOT, env=env, capture_output=True, text=True)
    (work / "pytest.log").write_text(result.stdout + result.stderr)
    return row["id"], "killed" if result.returncode == 1 else (
        "survived" if result.returncode == 0 else f"error {result.returncode}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    rows = [r for r in csv.DictReader(TABLE.open()) if not units or r["unit"] in units]
    if not rows:
        print("no mutant selected")
        return 1
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(run_one, rows))
    killed = sum(1 for _, status in results if status == "killed")
    for mutant, status in results:
        print(f"{mutant}: {status}")
    print(f"{killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
