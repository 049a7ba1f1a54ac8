#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table.

Lines are drawn with shuf from the RTL of the units, half of them control
lines. Each line gets the first operator of the fixed list that applies to
it. Later draws only add rows, so existing rows are kept as they are.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest"

# Fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("(!", "("),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|done|count|ptr|grant|full|empty|last|start|enable|stall|cancel)\b|_valid|_ready|_state|_count|_done")
SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|`include|module|endmodule|\.|assign\s+\w+\s*=\s*\w+\s*;)")


ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w\[\]:+\-* ]+?\s*(?:<=|=)\s*)(.*)$")


def mutate(text):
    """Return (old, new, line) for the first operator that applies, or None."""
    match = ASSIGN.match(text)
    head, body = (match.group(1), match.group(2)) if match else ("", text)
    for old, new in OPERATORS:
        # Keep the nonblocking assignment of an unmatched line intact
        if old == "<=" and not match:
            continue
        if old in body:
            return old, new, head + body.replace(old, new, 1)
    return None


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            for number, line in enumerate(path.read_text().splitlines(), 1):
                if not line.strip() or SKIP.match(line):
                    continue
                body = line.split("//", 1)[0]
                found = mutate(body)
                if not found:
                    continue
                kind = "control" if CONTROL.search(body) else "data"
                rows.append((unit, kind, str(path.relative_to(ROOT)), number, body.rstrip(), found[2].rstrip()))
    return rows


def shuf(lines, seed_file):
    result = subprocess.run(["shuf", f"--random-source={seed_file}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [l for l in result.stdout.splitlines() if l]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default=str(ROOT / "dv/mutants/seed.txt"))
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in existing}
    want = args.count - len(existing)
    if want <= 0:
        print("mutants: the table is full; nothing drawn")
        return 0

    pool = [r for r in candidates(args.units) if (r[2], str(r[3])) not in taken]
    keyed = {f"{r[2]}:{r[3]}": r for r in pool}
    drawn = {"control": [], "data": []}
    for key in shuf(sorted(keyed), args.seed_file):
        row = keyed[key]
        quota = (want + 1) // 2 if row[1] == "control" else want // 2
        if len(drawn[row[1]]) < quota:
            drawn[row[1]].append(row)
    first_test = {}
    for line in (ROOT / "dv/mutants/unit_tests.txt").read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) == 3:
            first_test[words[0]] = words[2]
    rows = existing[:]
    next_id = len(existing) + 1
    for row in drawn["control"] + drawn["data"]:
        unit, kind, path, number, old, new = row
        rows.append(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{old.strip()}\t{new.strip()}\t{first_test.get(unit, '')}")
        next_id += 1
    TABLE.write_text(HEADER + "\n" + "\n".join(rows) + "\n")
    print(f"mutants: {len(rows) - len(existing)} rows drawn into {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
