"""Merge the coverage data of the last test run and report it against the coverage targets.

Usage: python3 dv/cover/report.py [--min PERCENT]
Exit status is non-zero when no data is found, or when a figure is below the target or a cover
point of the verification plan is missed without a line in doc/known_issues.rst.
"""

import argparse
import csv
import fnmatch
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
DATA = ROOT / "build" / "sim"
OUT = ROOT / "build" / "coverage"
WAIVERS = HERE / "waivers.csv"
POINTS = HERE / "points.csv"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"

FIELD = "\x01"
VALUE = "\x02"
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse(line):
    match = POINT.match(line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split(FIELD)[1:]:
        key, _, value = item.partition(VALUE)
        fields[key] = value
    return fields, int(match.group(2))


def key_of(fields):
    return "".join(f"{FIELD}{key}{VALUE}{value}" for key, value in fields.items())


def source_line(path, number, cache={}):
    if path not in cache:
        cache[path] = (ROOT / path).read_text().splitlines() if (ROOT / path).is_file() else []
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return path


def normalize(fields):
    """One point per source location: a point hit in any build or instance is hit."""
    module = fields["page"].split("/", 1)[1].split("__", 1)[0]
    fields["page"] = fields["page"].split("/", 1)[0] + "/" + module
    fields["f"] = relative(fields["f"])
    if fields["t"] == "user":
        # generate loops keep their names, so each loop instance stays a point of its own
        inner = fields["h"].split(".u_cover.", 1)
        fields["h"] = module + "." + (inner[1] if len(inner) == 2 else fields["o"])
    else:
        fields["h"] = module
    return fields


def load_waivers():
    rows = list(csv.DictReader(WAIVERS.open())) if WAIVERS.exists() else []
    for row in rows:
        row["used"] = 0
        row["regex"] = re.compile(row["line"])
    return rows


def waived(fields, waivers):
    text = source_line(fields["f"], int(fields["l"]))
    for row in waivers:
        if fnmatch.fnmatch(fields["f"], row["file"]) and row["regex"].search(text):
            row["used"] += 1
            return True
    return False


def collect(files, waivers):
    merged = defaultdict(int)
    order = {}
    for path in files:
        for line in path.read_text(errors="replace").splitlines():
            parsed = parse(line)
            if parsed is None:
                continue
            fields, count = parsed
            fields = normalize(fields)
            kind = fields["t"]
            if kind in ("line", "branch"):
                if not fields["f"].startswith("rtl/") or waived(fields, waivers):
                    continue
            elif kind != "user":
                continue
            key = key_of(fields)
            order.setdefault(key, fields)
            merged[key] += count
    return merged, order


def summary(merged_dat):
    out = subprocess.run(["verilator_coverage", str(merged_dat)], capture_output=True, text=True,
                         check=True).stdout
    figures = {}
    for kind in ("line", "branch", "user"):
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", out, re.M)
        if not match:
            raise SystemExit(f"verilator_coverage gave no {kind} figure:\n{out}")
        figures[kind] = (float(match.group(1)), int(match.group(2)), int(match.group(3)))
    return out, figures


def cover_points(merged, order):
    hits = {}
    for key, fields in order.items():
        if fields["t"] == "user":
            hits[fields["h"]] = hits.get(fields["h"], 0) + merged[key]
    rows = []
    for row in csv.DictReader(POINTS.open()):
        names = row["covers"].split()
        found = {name: [h for h in hits if fnmatch.fnmatch(h, name)] for name in names}
        missed = [name for name, matched in found.items()
                  if not matched or any(hits[h] == 0 for h in matched)]
        rows.append((row["id"], row["point"], missed))
    return hits, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    files = sorted(DATA.rglob("coverage.dat"))
    if not files:
        print(f"no coverage data under {DATA.relative_to(ROOT)}: run make test first")
        return 1

    waivers = load_waivers()
    merged, order = collect(files, waivers)
    shutil.rmtree(OUT, ignore_errors=True)
    OUT.mkdir(parents=True)
    merged_dat = OUT / "merged.dat"
    with merged_dat.open("w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in merged.items():
            handle.write(f"C '{key}' {count}\n")
    subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), str(merged_dat)],
                   check=True, capture_output=True, cwd=ROOT)
    subprocess.run(["verilator_coverage", "--write-info", str(OUT / "coverage.info"),
                    str(merged_dat)], check=True, capture_output=True, cwd=ROOT)
    _, figures = summary(merged_dat)

    # per file
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for key, fields in order.items():
        if fields["t"] in ("line", "branch"):
            entry = per_file[fields["f"]][fields["t"]]
            entry[0] += merged[key] > 0
            entry[1] += 1
    print(f"{len(files)} coverage files merged from {DATA.relative_to(ROOT)}")
    print(f"{'file':44} {'lines':>13} {'branches':>13}")
    for name in sorted(per_file):
        cells = []
        for kind in ("line", "branch"):
            hit, total = per_file[name][kind]
            cells.append(f"{hit:5}/{total:<5} " + (f"{100 * hit / total:5.1f}%" if total else "     -"))
        print(f"{name:44} {cells[0]:>13} {cells[1]:>13}")
    built = {fields["f"] for fields in order.values()}
    listed = [line.strip() for line in (ROOT / "rtl" / "ydm_files.f").read_text().splitlines()
              if line.strip().endswith(".sv")]
    for name in listed:
        if f"rtl/{name}" not in built:
            print(f"rtl/{name:40} no coverage point")

    # waivers
    print("\nexclusions (dv/cover/waivers.csv)")
    for row in waivers:
        print(f"  {row['used']:4} points  {row['file']}  /{row['line']}/  {row['reason']}")

    # cover points of the verification plan
    hits, rows = cover_points(merged, order)
    known = KNOWN_ISSUES.read_text()
    unexplained = []
    print("\ncover points of doc/verification.rst")
    for point_id, text, missed in rows:
        listed_reason = re.search(rf"\bcover point {point_id}\b", known, re.I) is not None
        state = "hit" if not missed else ("missed, listed" if listed_reason else "missed")
        print(f"  {point_id:5} {state:15} {text}" + (f"  ({' '.join(missed)})" if missed else ""))
        if missed and not listed_reason:
            unexplained.append(point_id)
    print("\ncover properties")
    for name in sorted(hits):
        print(f"  {hits[name]:10}  {name}")

    print()
    failed = False
    for kind in ("line", "branch"):
        percent, hit, total = figures[kind]
        verdict = "pass" if percent >= args.min and total else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{kind:7} coverage {percent:5.1f}% ({hit}/{total}), target {args.min:.0f}%: {verdict}")
    percent, hit, total = figures["user"]
    print(f"cover properties hit {hit} of {total}")
    if unexplained:
        failed = True
        print(f"cover points missed without a line in doc/known_issues.rst: {' '.join(unexplained)}")
    print(f"annotated sources in {(OUT / 'annotated').relative_to(ROOT)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
