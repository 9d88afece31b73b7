#!/usr/bin/env python3
# =============================================================================
# check.py : dl_demap replay against the bit-true model
# =============================================================================
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"

# Format at reset, format committed in mid-superframe
RUNS = [
    ("qpsk", "16qam"),
    ("16qam", "64qam"),
    ("64qam", "3"),
    ("3", "qpsk"),
]


def run(command, cwd, log):
    with open(log, "w") as out:
        return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT).returncode


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check.py <unit build dir>")
    work = Path(sys.argv[1]).resolve() / "replay"
    work.mkdir(parents=True, exist_ok=True)

    # Harness build
    jobs = min(int(os.environ.get("JOBS", "2")), 2)
    build = [
        os.environ.get("VERILATOR", "verilator"), "--binary", "-j", str(jobs), "--assert",
        "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2", "-CFLAGS", "-O1",
        "-CFLAGS", "-w", "-Mdir", str(work / "obj"), "+define+DL_REDUCED",
        "-f", "rtl/dl_common.f", "-f", "rtl/demap/demap.f", "-f", "rtl/demap/sva.f",
        "dv/model/replay/tb_demap_replay.sv", "--top-module", "tb_demap_replay", "-o", "sim",
    ]
    if run(build, ROOT, work / "build.log") != 0:
        sys.exit(f"check.py: harness build failed, see {work / 'build.log'}")

    # Vectors, replay and comparison per run
    failed = 0
    for first, second in RUNS:
        name = f"{first}_{second}"
        vectors = work / name
        write = [sys.executable, str(MODEL / "demap_vectors.py"), "write", str(vectors),
                 "--build", "reduced", "--fmt", first, "--change-fmt", second,
                 "--abort-at", "45", "--stop-at", "100"]
        if run(write, ROOT, work / f"{name}_write.log") != 0:
            sys.exit(f"check.py: vector writer failed for {name}")
        if run([str(work / "obj" / "sim"), f"+dir={vectors}"], work, work / f"{name}_sim.log") != 0:
            sys.exit(f"check.py: replay of {name} failed")
        compare = [sys.executable, str(MODEL / "demap_vectors.py"), "check", str(vectors)]
        result = subprocess.run(compare, cwd=ROOT, capture_output=True, text=True)
        lines = result.stdout.strip().splitlines()
        summary = lines[-1] if lines else "no result"
        print(f"{name}: {summary}")
        if result.returncode != 0 or not re.search(r"\b[1-9]\d* passed, 0 failed$", summary):
            failed += 1
            print(result.stdout + result.stderr)

    print(f"TEST tb_demap model: {len(RUNS) - failed} runs passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
