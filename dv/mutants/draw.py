"""Draw one-line RTL faults for the mutant table.

Lines are drawn once with shuf from a fixed random source. New draws only add rows.
Usage: python3 dv/mutants/draw.py COUNT [--seed WORD]
"""

import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.csv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# unit: (files, test that must catch it)
UNITS = {
    "port": ("rtl/port/*.sv", "dv/unit/port"),
    "datapath": ("rtl/chan/ydm_{port_arb,rdret,wrdata,phy_if}.sv", "dv/unit/datapath"),
    "txq": ("rtl/chan/ydm_txq*.sv", "dv/unit/txq"),
    "sched": ("rtl/chan/ydm_{sched,timing}*.sv", "dv/unit/sched"),
    "refresh": ("rtl/chan/ydm_refresh*.sv", "dv/unit/refresh"),
    "seq": ("rtl/{chan/ydm_seq,regs/ydm_opctl}.sv", "dv/unit/seq"),
    "regs": ("rtl/{regs/ydm_regs,chan/ydm_counters}.sv", "dv/unit/regs"),
}

# fixed operator list, first match wins
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" < ", " >= "),
    (r" > ", " <= "),
    (r" >= ", " < "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|case)\b|\?|valid|ready|gnt|req|state|busy|hold|block|full|empty|"
                     r"count|ptr|mode|urgent|pin|held|ack")
SKIP = re.compile(r"^\s*(//|`|assert|cover|assume|input|output|parameter|localparam|typedef|import)")


def expand(pattern):
    out = subprocess.run(["bash", "-c", f"ls {pattern}"], cwd=ROOT, capture_output=True,
                         text=True, check=True)
    return out.stdout.split()


def candidates():
    rows = []
    for unit, (pattern, test) in UNITS.items():
        for name in expand(pattern):
            checks = False
            for number, text in enumerate((ROOT / name).read_text().splitlines(), 1):
                # assertion-only code is not product logic
                if re.match(r"\s*`ifdef YDM_ASSERT_ON", text):
                    checks = True
                elif checks and re.match(r"\s*`endif", text):
                    checks = False
                if checks or SKIP.match(text) or "YDM_" in text or re.search(r": g_\w*check", text):
                    continue
                for old, new in OPERATORS:
                    if re.search(old, text):
                        mutated = re.sub(old, new, text, count=1)
                        kind = "control" if CONTROL.search(text) else "data"
                        rows.append([unit, name, number, kind, text.strip(), mutated.strip(), test])
                        break
    return rows


def main():
    count = int(sys.argv[1])
    seed = sys.argv[3] if len(sys.argv) > 3 and sys.argv[2] == "--seed" else "yarker"
    pool = candidates()
    lines = "\n".join(str(i) for i in range(len(pool)))
    order = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"], input=lines,
                           capture_output=True, text=True, check=True).stdout.split()
    existing = list(csv.DictReader(TABLE.open())) if TABLE.exists() else []
    taken = {(r["file"], r["line"]) for r in existing}
    want = {"control": count // 2, "data": count - count // 2}
    rows = existing[:]
    for index in order:
        unit, name, number, kind, old, new, test = pool[int(index)]
        if want[kind] == 0 or (name, str(number)) in taken:
            continue
        want[kind] -= 1
        taken.add((name, str(number)))
        rows.append(dict(zip(FIELDS, [f"M{len(rows) + 1:02d}", unit, name, number, kind, old,
                                      new, test])))
        if not any(want.values()):
            break
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
