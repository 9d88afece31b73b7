#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge Verilator coverage and report it per unit
# =============================================================================

import argparse
import collections
import concurrent.futures
import fnmatch
import gzip
import pathlib
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
LINE_KINDS = {"block"}
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_exclusions(path):
    rules = []
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{line_number}: expected '<file pattern> <reason>'")
        rules.append(fields[0])
    return rules


def merge_files(sources, target, scratch):
    # Sixteen files at a time, so that the disk holds at most one batch
    # unpacked per job
    target.unlink(missing_ok=True)
    partial = scratch / "merged.dat"
    for start in range(0, len(sources), 16):
        inputs = []
        for number, source in enumerate(sources[start:start + 16]):
            if source.suffix == ".gz":
                unpacked = scratch / f"{number}.dat"
                with gzip.open(source, "rb") as stream, open(unpacked, "wb") as sink:
                    shutil.copyfileobj(stream, sink)
                source = unpacked
            inputs.append(str(source))
        earlier = [str(target)] if target.exists() else []
        subprocess.run(["verilator_coverage", "--write", str(partial)] + earlier + inputs, check=True)
        partial.replace(target)
        for name in scratch.glob("*.dat"):
            name.unlink()


def merge(build, merged, jobs):
    # Finished rows of a tidied run keep their data compressed. Each job
    # merges its share of the files, and the shares are merged last.
    plain = sorted(pathlib.Path(build).rglob("coverage.dat"))
    packed = sorted(pathlib.Path(build).rglob("coverage.dat.gz"))
    if not plain and not packed:
        sys.exit(f"no coverage.dat under {build}: run the tests with COVERAGE=1 first")
    sources = plain + packed
    merged.unlink(missing_ok=True)
    with tempfile.TemporaryDirectory(dir=merged.parent) as scratch:
        scratch = pathlib.Path(scratch)
        shares = [sources[i::jobs] for i in range(min(jobs, len(sources)))]
        parts = [scratch / f"share{i}.dat" for i in range(len(shares))]
        folders = [scratch / f"share{i}" for i in range(len(shares))]
        for folder in folders:
            folder.mkdir()
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(shares)) as pool:
            for job in [pool.submit(merge_files, *args) for args in zip(shares, parts, folders)]:
                job.result()
        (scratch / "last").mkdir()
        merge_files(parts, merged, scratch / "last")
    info = merged.with_suffix(".info")
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    return info, len(sources)


# A rule is a file pattern, or <file>:<line> or <file>:<line>:<kind> for the
# points of one source line. A line rule that matches no point fails, so that
# it cannot drift onto other code when the file changes.
def tally(info, excluded):
    counts = collections.defaultdict(lambda: collections.Counter())
    used = set()
    source = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
            if source.startswith(str(ROOT) + "/"):
                source = source[len(str(ROOT)) + 1:]
            continue
        if not line.startswith("BRDA:") or not source.startswith("rtl/"):
            continue
        if any(fnmatch.fnmatch(source, rule) for rule in excluded):
            continue
        line_number, _, name, hits = line[5:].split(",", 3)
        kind = "toggle" if "->" in name else name.split(":", 1)[0]
        point = f"{source}:{line_number}:{kind}"
        matched = [rule for rule in excluded if ":" in rule and
                   (fnmatch.fnmatch(point, rule) or fnmatch.fnmatch(point, rule + ":*"))]
        if matched:
            used.update(matched)
            continue
        if kind in LINE_KINDS:
            group = "line"
        elif kind in BRANCH_KINDS:
            group = "branch"
        elif kind == "toggle":
            group = "toggle"
        else:
            continue
        unit = source.split("/")[1] if source.count("/") > 1 else "top"
        hit = int(hits) > 0
        for key in (unit, "total"):
            counts[key][group + "_all"] += 1
            counts[key][group + "_hit"] += hit
    stale = [rule for rule in excluded if ":" in rule and rule not in used]
    if stale:
        sys.exit(f"exclusion rules that match no coverage point: {', '.join(stale)}")
    return counts


def cover_bins(merged):
    bins = collections.Counter()
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(f.split("\x02", 1) for f in key.split("\x01") if "\x02" in f)
        if fields.get("t") == "covergroup":
            bins[fields["h"]] += int(count)
    return bins


def read_holes(path):
    holes = {}
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{line_number}: expected '<bin> <reason>'")
        holes[fields[0]] = fields[1]
    return holes


def percent(counter, group):
    total = counter[group + "_all"]
    return 100.0 * counter[group + "_hit"] / total if total else None


def shown(value, width):
    return f"{'-':>{width}}" if value is None else f"{value:{width}.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--holes", default="dv/coverage/holes.txt")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    merged = build / "merged.dat"
    info, runs = merge(build, merged, max(1, args.jobs))
    counts = tally(info, read_exclusions(ROOT / args.exclusions))
    if "total" not in counts:
        sys.exit("no RTL coverage points found")

    print(f"coverage merged from {runs} runs into {merged}")
    print(f"{'unit':<10} {'line %':>8} {'branch %':>9} {'toggle %':>9}")
    for unit in sorted(counts):
        c = counts[unit]
        print(f"{unit:<10} {shown(percent(c, 'line'), 8)} {shown(percent(c, 'branch'), 9)} "
              f"{shown(percent(c, 'toggle'), 9)}")

    total = counts["total"]
    failed = [g for g in ("line", "branch") if (percent(total, g) or 0.0) < args.goal]
    for group in failed:
        print(f"{group} coverage {percent(total, group):.1f} % is under the goal of {args.goal:.0f} %")

    bins = cover_bins(merged)
    holes = read_holes(ROOT / args.holes)
    if not bins:
        print("no functional cover points found in the coverage data")
        failed.append("cover points")
    unexplained = [name for name, count in sorted(bins.items()) if count == 0 and name not in holes]
    hit = sum(1 for count in bins.values() if count)
    print(f"cover points: {hit} of {len(bins)} bins hit")
    for name, count in sorted(bins.items()):
        if count == 0:
            print(f"  hole {name}: {holes.get(name, 'no reason given')}")
    if unexplained:
        failed.append("cover points")
    checks = 3
    print(f"{checks - len(failed)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
