#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines with shuf and pick faults
# =============================================================================
#
# Appends rows to the mutant table. Lines are drawn once with shuf from a fixed
# random source, so a later draw only adds rows. Each row holds one deliberate
# one-line fault for testing the testbenches; none of them is ever applied to
# the product tree.

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" > ", " >= "),
    (" < ", " <= "),
    (">>>", ">>"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

# Control: decisions, comparisons, logic operators and flag constants.
# Data: arithmetic on values with none of those.
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|==|!=|>=|&&|\|\||1'b[01]|!\w|\s[<>]\s")
ARITHMETIC = re.compile(r"\s[-+*]\s|>>>|<<<")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic\s+\w+\s*;|"
                  r"localparam|parameter|typedef|assert|assume|cover|property|bind)")


def added_lines(path, since):
    # Line numbers that the change since a revision added to a file
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidates(unit_files, taken, since=None):
    rows = []
    for path in unit_files:
        text = path.read_text().splitlines()
        added = added_lines(path, since) if since else None
        for number, line in enumerate(text, 1):
            if added is not None and number not in added:
                continue
            if SKIP.match(line) or "<=" not in line and "=" not in line and "if" not in line:
                continue
            # The runner finds a moved line by its text, so it must be unique
            relative = path.relative_to(ROOT).as_posix()
            if (relative, line.strip()) in taken or text.count(line) > 1:
                continue
            if "assert" in line or "$" in line:
                continue
            # Loop headers only move an index out of range, and a changed
            # generate condition leaves a named block undefined
            if re.match(r"^\s*for\s*\(", line) or re.search(r"\bbegin\s*:", line):
                continue
            for old, new in OPERATORS:
                if old == "<=" and re.search(r"^\s*(else\s+)?(if\s*\(.*\)\s*)?[\w\[\]\.:*+-]+\s*<=", line):
                    # A nonblocking assignment is not a comparison
                    if line.count("<=") < 2:
                        continue
                if old in line:
                    if CONTROL.search(line):
                        kind = "control"
                    elif ARITHMETIC.search(line):
                        kind = "data"
                    else:
                        break
                    rows.append((relative, number, old, new, kind))
                    break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--test", default="-")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="dalian-dsp mutants")
    parser.add_argument("--since", help="draw only lines added since this revision")
    args = parser.parse_args()

    files = []
    for unit in args.units:
        files += sorted(p for p in (ROOT / "rtl" / unit).glob("*.sv") if not p.name.endswith("_sva.sv"))
    table = ROOT / args.table
    existing = table.read_text().splitlines() if table.exists() else []
    body = [line.split("\t") for line in existing if line and not line.startswith(("#", "id"))]
    rows = candidates(files, {(fields[1], fields[4]) for fields in body}, args.since)
    control = [r for r in rows if r[4] == "control"]
    data = [r for r in rows if r[4] == "data"]

    # shuf reads its randomness from a byte stream made from the fixed seed
    source = pathlib.Path(tempfile.mkstemp()[1])
    source.write_bytes(b"".join(hashlib.sha256(f"{args.seed}/{i}".encode()).digest() for i in range(8192)))

    def draw(pool, count):
        listing = "\n".join(f"{i}" for i in range(len(pool)))
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                             input=listing, capture_output=True, text=True, check=True).stdout
        return [pool[int(i)] for i in out.split()]

    half = (args.count + 1) // 2
    chosen = draw(control, half) + draw(data, args.count - half)

    # Rows that left the table keep their ids
    next_id = 1 + max((int(fields[0][1:]) for fields in body), default=0)
    with open(table, "a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row is one planted fault, applied only to a copy\n")
            handle.write("id\tfile\tline\tkind\told\tnew\ttest\tci\tresolution\n")
        for path, number, old, new, kind in chosen:
            line = (ROOT / path).read_text().splitlines()[number - 1]
            new_line = line.replace(old, new, 1)
            handle.write(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{line.strip()}\t{new_line.strip()}\t{args.test}\tno\t\n")
            next_id += 1
    print(f"drew {len(chosen)} rows into {args.table}")


if __name__ == "__main__":
    sys.exit(main())
