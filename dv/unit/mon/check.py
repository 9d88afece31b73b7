#!/usr/bin/env python3
# =============================================================================
# check.py : tb_mon controls against the bit-true dl_mon model
# =============================================================================
import sys
from dataclasses import replace
from pathlib import Path
from types import SimpleNamespace

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dl_model.config import Config  # noqa: E402
from dl_model.mon import Mon  # noqa: E402
from dl_model.params import build  # noqa: E402

ACQ_FRAME = 4


def read_runs(path):
    runs = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "X":
            runs.append({"name": fields[1], "setting": [int(v) for v in fields[2:]], "steps": []})
        elif fields[0] == "S":
            runs[-1]["steps"].append([int(v) for v in fields[1:]])
        else:
            sys.exit(f"check.py: unparsed line: {line}")
    return runs


# =============================================================================
# Controls seen in every step, before the step updates them
# =============================================================================
def check_run(run, sizes):
    fmt, frame_timeout, *dwell = run["setting"]
    timeout = [0] * 7
    timeout[ACQ_FRAME] = frame_timeout
    # The lock tests of ACQ_RDE and ACQ_FOE_DA pass from the first step they are evaluated
    cfg = replace(Config(), fmt=fmt, dwell=tuple(dwell), timeout=tuple(timeout), ted_lock_thresh=10,
                  nv_default=100, slip_burst=0, snr_floor=0, rde_window=0)
    mon = Mon(sizes, cfg)
    passed = failed = 0
    for index, (frame_lock, *seen) in enumerate(run["steps"]):
        ctl = mon.ctl
        expected = [ctl.state, ctl.err_mode, ctl.eq_run, ctl.foe_run, ctl.frame_run, ctl.track]
        if seen == expected:
            passed += 1
        else:
            failed += 1
            if failed <= 3:
                print(f"{run['name']} step {index}: rtl {seen} model {expected}")
        sb = SimpleNamespace(seq=index, ted_lock=0, slip=0, live=1)
        mon.step(SimpleNamespace(sb=sb, valid=False, sf_start=False), 1, frame_lock, cfg)
    return passed, failed


def main():
    folder = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    runs = read_runs(folder / "mon_log.txt")
    if not runs:
        sys.exit("check.py: no runs in mon_log.txt")
    sizes = build("reduced")
    passed = failed = 0
    for run in runs:
        run_passed, run_failed = check_run(run, sizes)
        passed += run_passed
        failed += run_failed + (0 if run["steps"] else 1)
    print(f"TEST tb_mon model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
