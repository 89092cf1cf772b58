"""Apply each mutant of table.csv to a copy of rtl/ and run the test named in its row.

A mutant is killed when its test fails, the testbench's cycle watchdog included. A copy that
does not build, a test that runs past the wall-clock limit and a row whose old text is gone are
reported and never counted as kills. Exit status is non-zero if a selected mutant survives
without a waiver, does not build or times out.
Usage: python3 dv/mutants/run.py [--ids M01,M02] [--units u1,u2] [--jobs N] [--timeout S]
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "table.csv"
WAIVERS = HERE / "waivers.csv"
WORK = ROOT / "build" / "mutants"

# lines may move while the RTL is edited, so the old text is searched this far either side
WINDOW = 60
MAX_WAIVED = 2


def locate(lines, row):
    """Index of the row's old text: the only match in the file, or the one nearest its line."""
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(found) > 1:
        listed = int(row["line"]) - 1
        found = sorted((abs(index - listed), index) for index in found
                       if abs(index - listed) <= WINDOW)
        # two copies at the same distance cannot be told apart
        if len(found) > 1 and found[0][0] == found[1][0]:
            return None
        found = [index for _, index in found[:1]]
    return found[0] if found else None


def apply(row, rtl):
    path = rtl / Path(row["file"]).relative_to("rtl")
    if not path.is_file():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def builds(rtl):
    # slang elaborates the small build in well under a second, and the unit harness build that
    # follows catches what it does not
    result = subprocess.run(
        ["slang", "--quiet", "-F", str(rtl / "ydm_small.f"), "--top", "ydm_top"],
        capture_output=True, text=True)
    return result.returncode == 0


def run_one(row, timeout):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    if not apply(row, work / "rtl"):
        return "line gone", 0.0
    if not builds(work / "rtl"):
        return "does not build", 0.0

    env = dict(os.environ, YDM_RTL=str(work / "rtl"), YDM_BUILD=str(work / "build"),
               YDM_COVERAGE="0")
    start = time.monotonic()
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", row["test"]],
            cwd=ROOT, env=env, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired as expired:
        (work / "pytest.log").write_text(str(expired.stdout or ""))
        return "time-out", time.monotonic() - start
    elapsed = time.monotonic() - start
    (work / "pytest.log").write_text(result.stdout + result.stderr)
    return classify(result.returncode, result.stdout + result.stderr), elapsed


def classify(returncode, log):
    if returncode == 0:
        return "survived"
    if returncode != 1:
        return f"error {returncode}"
    # A failed compile of the unit harness is a build error, not a kill. An assertion that
    # fires in simulation and a lint test that fails on warnings print neither of these.
    if re.search(r"%Error: Exiting due to \d+ error|make(\[\d+\])?: \*\*\*", log):
        return "does not build"
    return "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", default="")
    parser.add_argument("--units", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=1800)
    args = parser.parse_args()
    ids = set(filter(None, args.ids.split(",")))
    units = set(filter(None, args.units.split(",")))
    rows = [row for row in csv.DictReader(TABLE.open())
            if (not ids or row["id"] in ids) and (not units or row["unit"] in units)]
    if not rows:
        print("no mutant selected")
        return 1
    waivers = {row["id"]: row["reason"] for row in csv.DictReader(WAIVERS.open())} \
        if WAIVERS.exists() else {}
    if len(waivers) > MAX_WAIVED:
        print(f"{len(waivers)} waived mutants, at most {MAX_WAIVED} are allowed")
        return 1

    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout), rows))

    WORK.mkdir(parents=True, exist_ok=True)
    counts = {}
    failed = []
    with (WORK / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "kind", "status", "seconds"])
        for row, (status, elapsed) in zip(rows, results):
            if status == "survived" and row["id"] in waivers:
                status = "survived, waived"
            counts[status] = counts.get(status, 0) + 1
            writer.writerow([row["id"], row["unit"], row["kind"], status, f"{elapsed:.0f}"])
            print(f"{row['id']} {row['unit']:9} {row['kind']:8} {status:17} {elapsed:6.0f} s  "
                  f"{row['file']}: {row['old']}")
            if status not in ("killed", "survived, waived", "line gone"):
                failed.append(row["id"])
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    if counts.get("line gone"):
        print("rows whose line is gone leave the table")
    if failed:
        print(f"not killed: {' '.join(failed)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
