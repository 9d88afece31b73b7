#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
#
# The rows of the table are deliberate test bugs. Each one is applied to a
# private copy of the tree, never to the product files. A mutant counts as
# killed only when its test builds and then fails (a check or the cycle
# watchdog). A build error or a wall-clock time-out is not a kill.

import argparse
import os
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
COPY = ["rtl", "dv", "scripts", "sw", "syn", "Makefile"]
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402


def read_table(path):
    rows = []
    header = None
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        rows.append(dict(zip(header, fields)))
    return rows


def commands(test, build, root, top_jobs=2):
    # unit:<bench> or top:<name in dv/tests.txt>, built once and then started
    kind, name = test.split(":")
    if kind == "unit":
        folder = f"{build}/unit/{name}"
        lock = run_tests.unit_lock(name)

        # A reduced-build unit row compiles its per-cycle code at -O0. Its
        # run lasts seconds, so the shorter compile lowers the CPU time of
        # the row. The full-build benches keep -O1.
        level = "-O1" if lock else "-O0"
        build_cmd = (f"mkdir -p {folder} && verilator $(make -s print-vsim-flags JOBS=2 OPT_FAST_LEVEL={level}) "
                     f"-Mdir {folder} -f dv/unit/{name}/tb.f --top-module tb_{name} -o sim")
        if lock:
            build_cmd = f"{lock}sh -c '{build_cmd}'"
        run_cmd = f"(cd {folder} && ./sim {run_tests.SIM_FLAGS} +outdir=.)"
        if (ROOT / "dv" / "unit" / name / "check.py").exists():
            run_cmd += f" && python3 dv/unit/{name}/check.py {folder}"
        return build_cmd, run_cmd
    if kind == "top":
        entry = next(t for t in run_tests.parse_list(ROOT / "dv" / "tests.txt", "top") if t["name"] == name)
        build_cmd = f"make --no-print-directory top-build-{entry['arg']} BUILD={build} JOBS={top_jobs}"
        return build_cmd, run_tests.top_command(entry, build, root)
    raise ValueError(f"unknown test reference {test}")


def row_weight(row):
    kind, name = row["test"].split(":")
    if kind == "top":
        return (1, 0)
    return (0, run_tests.source_bytes(f"dv/unit/{name}/tb.f"))


def run_row(row, build_root, timeout, top_jobs):
    work = build_root / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy2(source, work / item)

    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that moved but is still unique in its file is the same line
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line-gone", "the drawn line no longer matches the table"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    build_cmd, run_cmd = commands(row["test"], work / "build", work, top_jobs)
    log = open(work / "mutant.log", "w")
    built = subprocess.run(build_cmd, shell=True, cwd=work, stdout=log, stderr=subprocess.STDOUT)
    if built.returncode != 0:
        return row, "no-build", "the mutant does not build"
    try:
        result = subprocess.run(run_cmd, shell=True, cwd=work, stdout=log,
                                stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", f"wall-clock limit of {timeout} s (not a kill)"
    if result.returncode != 0:
        return row, "killed", ""
    return row, "survived", "the test passed with the fault in place"


def tidy(work):
    # Keep the log of a finished row and free its copy and build, because
    # the whole table would not fit a small disk
    for item in work.iterdir():
        if item.name == "mutant.log":
            continue
        if item.is_dir():
            shutil.rmtree(item, ignore_errors=True)
        else:
            item.unlink(missing_ok=True)


def equivalence(config, mutant_tree):
    # A survivor counts only if eqy proves the mutated function equal. A
    # configuration that reads the mutated unit itself names its copy of the
    # tree as @MUTANT@.
    folder = ROOT / "dv" / "mutants" / "eqy"
    work = pathlib.Path("/tmp") / f"eqy_{mutant_tree.name}_{pathlib.Path(config).stem}_{os.getpid()}"
    filled = work.with_suffix(".eqy")
    filled.write_text((folder / config).read_text().replace("@MUTANT@", str(mutant_tree)))
    try:
        result = subprocess.run(["eqy", "-f", str(filled), "-d", str(work)], cwd=folder,
                                stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, timeout=600)
    except subprocess.TimeoutExpired:
        return "timeout", f"eqy did not finish {config} in 600 s"
    finally:
        shutil.rmtree(work, ignore_errors=True)
        filled.unlink(missing_ok=True)
    if result.returncode == 0:
        return "equivalent", f"proved by {config}"
    return "unproved", f"eqy did not prove {config}"


def run_and_prove(row, build_root, timeout, top_jobs):
    # The proof of a survivor runs in the row's own job, beside the others
    row, outcome, note = run_row(row, build_root, timeout, top_jobs)
    resolution = row.get("resolution", "")
    if outcome == "survived" and resolution.startswith("eqy:"):
        outcome, note = equivalence(resolution[4:], build_root / row["id"])
    return row, outcome, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--all", action="store_true", help="run rows not yet in CI too")
    parser.add_argument("--only", nargs="+", default=[], help="run just these ids")
    parser.add_argument("--keep", action="store_true", help="keep each row's copy and build")
    args = parser.parse_args()

    rows = read_table(ROOT / args.table)
    selected = [r for r in rows if args.all or args.only or r.get("ci") == "yes"]
    selected = [r for r in selected if not args.only or r["id"] in args.only]
    if not selected:
        sys.exit("no mutant rows selected")
    build_root = (ROOT / args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)

    # Compiler cache
    if os.environ.get("OBJCACHE"):
        os.environ.setdefault("CCACHE_DIR", str(build_root / "ccache"))
        os.environ["CCACHE_BASEDIR"] = str(build_root)
        print(f"compiler cache: {os.environ['OBJCACHE']} in {os.environ['CCACHE_DIR']}", flush=True)
    else:
        print("compiler cache: none, every mutant compiles from scratch", flush=True)

    # A top-level row builds the whole reduced design, so it starts first and
    # with every job, and the unit rows follow largest testbench first
    selected.sort(key=row_weight, reverse=True)
    top_jobs = max(2, args.jobs)

    # Only a survivor can be proved, waived or listed, and a row that cannot
    # run (no build, line gone, wall-clock limit) always fails
    killed = equivalent = not_killed = waived = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_and_prove, r, build_root, args.timeout, top_jobs) for r in selected]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, note = future.result()
            resolution = row.get("resolution", "")
            if not args.keep:
                tidy(build_root / row["id"])
            if outcome == "killed":
                killed += 1
            elif outcome == "equivalent":
                equivalent += 1
            elif outcome == "survived" and resolution.startswith("waived:"):
                waived += 1
                note = resolution
            elif outcome == "survived" and resolution.startswith("KI-"):
                known += 1
                note = f"{note} (listed as {resolution})"
            else:
                not_killed += 1
            print(f"{row['id']:<5} {outcome:<11} {row['file']}:{row['line']} {note}", flush=True)

    if waived > 2:
        print(f"{waived} waived survivors, at most two are allowed")
        not_killed += waived - 2
    outside = sum(1 for r in rows if r.get("ci") != "yes")
    print(f"rows run: {len(selected)} of {len(rows)}; rows not in CI yet: {outside}; waived survivors: {waived}; "
          f"known survivors listed in doc/known_issues.rst: {known}")
    print(f"{killed} killed, {equivalent} proved equivalent, {not_killed} failed")
    sys.exit(1 if not_killed else 0)


if __name__ == "__main__":
    main()
