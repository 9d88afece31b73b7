#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the regression list and summarize
# =============================================================================

import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SIM_FLAGS = "+verilator+rand+reset+2 +verilator+seed+1"
OBJECT_SUFFIXES = (".o", ".a", ".gch", ".d")


def parse_list(path, kind_filter):
    tests = []
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = shlex.split(line)
        if len(fields) < 4:
            sys.exit(f"{path}:{line_number}: expected 'name kind arg expect [plusargs]'")
        name, kind, arg, expect = fields[:4]
        if expect not in ("pass",) and not expect.startswith("KI-"):
            sys.exit(f"{path}:{line_number}: expect must be 'pass' or a KI-<n> reference")
        if kind not in ("unit", "top", "pytest", "formal"):
            sys.exit(f"{path}:{line_number}: unknown kind {kind}")
        extra = [f for f in fields[4:] if not f.startswith("fails=")]
        fails = [f[len("fails="):] for f in fields[4:] if f.startswith("fails=")]
        if fails and not expect.startswith("KI-"):
            sys.exit(f"{path}:{line_number}: fails= belongs to a known-failure row")
        if kind_filter and kind != kind_filter:
            continue
        tests.append(dict(name=name, kind=kind, arg=arg, expect=expect, extra=extra,
                          fails=fails[0] if fails else ""))
    return tests


# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------
# A known-failure row fails as listed only when it built, ran to its end and
# every failing check in its log is the one named by its fails= pattern. The
# closing $fatal of a testbench with failed checks, and the $stop that
# Verilator prints after it, are not failures of their own.
FAILURE_LINE = re.compile(r"^FAIL|^(\[\d+\] )?%(Error|Fatal)")
CLOSING_LINE = re.compile(r"^(\[\d+\] )?%Fatal: .*: tb_\w+( \w+)? failed$|^%Error: .*: Verilog \$stop$")


def known_failure(test, log):
    if not test["fails"]:
        return False, "no fails= pattern recorded for this known failure"
    try:
        lines = pathlib.Path(log).read_text(errors="replace").splitlines()
    except OSError:
        return False, "no log"
    pattern = re.compile(test["fails"])
    expected = [line for line in lines if FAILURE_LINE.match(line) and pattern.search(line)]
    other = [line for line in lines if FAILURE_LINE.match(line) and not pattern.search(line)
             and not CLOSING_LINE.match(line)]
    if not expected:
        return False, f"log does not show the listed failure /{test['fails']}/"
    if other:
        return False, f"failed otherwise: {other[0][:120]}"
    return True, ""


# -----------------------------------------------------------------------------
# Scheduling
# -----------------------------------------------------------------------------
# Longest first, so that no single row forms the tail. A top-level row costs
# its cycle limit, twice over when the model replays it, and a unit row the
# size of the sources that it compiles. Proofs and model self-tests have no
# such measure and start ahead of the unit rows.
def plusarg(test, name, default):
    for item in test["extra"]:
        if item.startswith(f"+{name}="):
            return int(item.split("=", 1)[1])
    return default


def source_bytes(file_list, seen=None):
    seen = set() if seen is None else seen
    total = 0
    for line in (ROOT / file_list).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            total += source_bytes(line[3:].strip(), seen)
        elif line and not line.startswith(("+", "-", "//")) and line not in seen:
            seen.add(line)
            path = ROOT / line
            total += path.stat().st_size if path.exists() else 0
    return total


def weight(test):
    if test["kind"] == "top":
        cycles = plusarg(test, "max_cycles", 200000)
        return cycles * (2 if plusarg(test, "model", 1) else 1)
    if test["kind"] == "unit":
        return source_bytes(f"dv/unit/{test['arg']}/tb.f")
    return float("inf")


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
    # Drop recordings and objects over 1 MB and compress the coverage data,
    # keeping logs, so that the whole list fits a small disk
    if folder is None or not folder.is_dir():
        return
    for item in list(folder.rglob("*")):
        if not item.is_file():
            continue
        if item.name == "coverage.dat":
            subprocess.run(["gzip", "-f", "-1", str(item)], check=False)
        elif item.suffix in OBJECT_SUFFIXES or \
                not item.name.endswith((".log", ".gz")) and item.stat().st_size > 1 << 20:
            item.unlink(missing_ok=True)


def tidy_build(folder):
    # A linked testbench needs only its executable
    for item in pathlib.Path(folder).glob("*"):
        if item.is_file() and item.suffix in OBJECT_SUFFIXES:
            item.unlink(missing_ok=True)


def log_tail(log, lines=25):
    try:
        text = pathlib.Path(log).read_text(errors="replace").splitlines()
    except OSError:
        return ""
    return "".join(f"    | {line[:160]}\n" for line in text[-lines:])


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
    parser.add_argument("--run-jobs", type=int, default=0, help="jobs for top-level rows (default --jobs)")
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
            return
        if test["expect"] != "pass" and reason.startswith("exit "):
            listed, reason = known_failure(test, log)
            if listed:
                known += 1
                print(f"KNOWN-FAIL  {test['name']} ({test['expect']}, {seconds:.0f} s)", flush=True)
                return
        failed += 1
        print(f"FAIL        {test['name']} ({reason}, {seconds:.0f} s, log {log})", flush=True)
        print(log_tail(log), end="", flush=True)

    def compile_top(build_name):
        log = pathlib.Path(args.build) / "logs" / f"top-build-{build_name}.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        with open(log, "w") as handle:
            step = subprocess.run(f"make --no-print-directory top-build-{build_name} BUILD={args.build} JOBS={args.jobs}",
                                  shell=True, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        if step.returncode != 0:
            print(f"FAIL        top-build-{build_name} (exit {step.returncode}, log {log})", flush=True)
            print(log_tail(log), end="", flush=True)
        elif args.tidy:
            tidy_build(pathlib.Path(args.build) / f"top_{build_name}")
        return build_name, step.returncode == 0

    # Top-level testbenches compile first and their rows start once the
    # build is there. Rows then go longest first, top-level rows ahead of the
    # rest because their build has already held them back. The job count
    # bounds the builds, unit rows and proofs. A top-level row only runs its
    # built testbench and the model in a few hundred MB, so these rows may
    # fill up to --run-jobs.
    top_builds = sorted({t["arg"] for t in tests if t["kind"] == "top"})
    pending = sorted(tests, key=lambda t: (t["kind"] == "top", weight(t)), reverse=True)
    built = {}
    slots = max(args.jobs, args.run_jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots) as pool:
        running = {pool.submit(compile_top, b): None for b in top_builds}
        while pending or running:
            for test in [t for t in pending if t["kind"] == "top" and built.get(t["arg"]) is False]:
                pending.remove(test)
                report(test, False, "top-level testbench did not compile", 0.0, "-")
            while pending and len(running) < slots:
                heavy = sum(1 for t in running.values() if t is None or t["kind"] != "top")
                ready = [t for t in pending if t["kind"] == "top" and built.get(t["arg"])] + \
                        [t for t in pending if t["kind"] != "top" and heavy < args.jobs]
                if not ready:
                    break
                pending.remove(ready[0])
                running[pool.submit(run_one, ready[0], args.build, args.timeout, args.tidy)] = ready[0]
            if not running:
                continue
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                test = running.pop(job)
                if test is None:
                    name, ok = job.result()
                    built[name] = ok
                else:
                    report(*job.result())

    print(f"known failures listed in doc/known_issues.rst: {known}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
