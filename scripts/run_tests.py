#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the regression list and summarize
# =============================================================================

import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SIM_FLAGS = "+verilator+rand+reset+2 +verilator+seed+1"


def parse_list(path, kind_filter):
    tests = []
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 4:
            sys.exit(f"{path}:{line_number}: expected 'name kind arg expect [plusargs]'")
        name, kind, arg, expect = fields[:4]
        if expect not in ("pass",) and not expect.startswith("KI-"):
            sys.exit(f"{path}:{line_number}: expect must be 'pass' or a KI-<n> reference")
        if kind not in ("unit", "top", "pytest", "formal"):
            sys.exit(f"{path}:{line_number}: unknown kind {kind}")
        if kind_filter and kind != kind_filter:
            continue
        tests.append(dict(name=name, kind=kind, arg=arg, expect=expect, extra=fields[4:]))
    return tests


def command_for(test, build):
    kind, arg, name = test["kind"], test["arg"], test["name"]
    if kind == "unit":
        return f"{unit_lock(arg)}make --no-print-directory unit-{arg} BUILD={build} JOBS=2", ROOT
    if kind == "pytest":
        return f"make --no-print-directory {arg} BUILD={build}", ROOT
    if kind == "formal":
        folder = ROOT / "dv" / "formal" / arg
        work = pathlib.Path(build).resolve() / "formal" / name
        return f"mkdir -p {work.parent} && sby -f -d {work} {' '.join(test['extra'])}", folder
    return top_command(test, build), ROOT


def unit_lock(name):
    # A full-build testbench compiles only while no other full build does
    if "DL_REDUCED" in (ROOT / "dv" / "unit" / name / "tb.f").read_text():
        return ""
    return "flock /tmp/dl_full.lock "


def top_command(test, build, root=ROOT):
    # Start the compiled top-level testbench, also for run_mutants.py
    run_dir = pathlib.Path(build).resolve() / "runs" / test["name"]
    plusargs = " ".join(test["extra"])
    if "+test=" not in plusargs:
        plusargs += f" +test={test['name']}"
    sim = pathlib.Path(build).resolve() / f"top_{test['arg']}" / "sim"
    return (f"rm -rf {run_dir} && mkdir -p {run_dir} && cd {run_dir} && "
            f"{sim} {SIM_FLAGS} {plusargs} "
            f"+root={root} +regs={root}/sw/dl_regs.h +outdir={run_dir}")


def data_folder(test, build):
    # Where a finished test leaves its recordings
    if test["kind"] == "unit":
        return pathlib.Path(build) / "unit" / test["arg"]
    if test["kind"] == "top":
        return pathlib.Path(build).resolve() / "runs" / test["name"]
    return None


def tidy(folder):
    # Drop recordings and objects over 1 MB, keeping logs and coverage data,
    # so that the whole list fits a small disk
    if folder is None or not folder.is_dir():
        return
    for item in folder.rglob("*"):
        if item.is_file() and item.name != "coverage.dat" and not item.name.endswith(".log") \
                and item.stat().st_size > 1 << 20:
            item.unlink(missing_ok=True)


def run_one(test, build, timeout, clean=False):
    command, cwd = command_for(test, build)
    log = pathlib.Path(build) / "logs" / f"{test['name']}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, shell=True, cwd=cwd, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            passed = result.returncode == 0
            reason = "" if passed else f"exit {result.returncode}"
        except subprocess.TimeoutExpired:
            passed, reason = False, f"wall-clock limit of {timeout} s"
    if clean:
        tidy(data_folder(test, build))
    return test, passed, reason, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--kind", default="")
    # A guard against a hung process only; each test's own cycle watchdog is
    # the check. top_rate_limit_foe takes about 680 s with coverage on an idle
    # host, so 900 s left no room for a loaded one.
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--tidy", action="store_true", help="delete large recordings after each test")
    args = parser.parse_args()

    tests = parse_list(ROOT / args.list, args.kind)
    if not tests:
        sys.exit("no tests selected")

    passed = failed = known = 0

    def report(test, ok, reason, seconds, log):
        nonlocal passed, failed, known
        if ok:
            passed += 1
            label = "PASS" if test["expect"] == "pass" else f"PASS        (listed as {test['expect']})"
            print(f"{label:<11} {test['name']} ({seconds:.0f} s)", flush=True)
        elif test["expect"] == "pass":
            failed += 1
            print(f"FAIL        {test['name']} ({reason}, {seconds:.0f} s, log {log})", flush=True)
        else:
            known += 1
            print(f"KNOWN-FAIL  {test['name']} ({test['expect']}, {reason}, {seconds:.0f} s)", flush=True)

    def compile_top(build_name):
        step = subprocess.run(f"make --no-print-directory top-build-{build_name} BUILD={args.build} JOBS={args.jobs}",
                              shell=True, cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        return step.returncode == 0

    def run_top(test, build_future):
        if not build_future.result():
            return test, False, "top-level testbench did not compile", 0.0, "-"
        return run_one(test, args.build, args.timeout, args.tidy)

    # Top-level testbenches compile while the unit tests run
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = {b: pool.submit(compile_top, b)
                  for b in sorted({t["arg"] for t in tests if t["kind"] == "top"})}
        jobs = [pool.submit(run_one, t, args.build, args.timeout, args.tidy)
                for t in tests if t["kind"] != "top"]
        jobs += [pool.submit(run_top, t, builds[t["arg"]]) for t in tests if t["kind"] == "top"]
        for job in concurrent.futures.as_completed(jobs):
            report(*job.result())

    print(f"known failures listed in doc/known_issues.rst: {known}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
