#!/usr/bin/env python3
# =============================================================================
# replay_compare.py : compare a replay harness log with model records
# =============================================================================

import argparse
import os
import pickle
import sys

UNITS = ("ted", "itp", "mimo", "grad", "err", "foe", "cpr", "frame", "mon", "csr")
LOGS = {"itp": "itp_rtl.txt", "csr": "csr_rtl.txt"}
SEARCH = range(-3, 4)


def hex_int(token):
    return int(token, 16)


# =============================================================================
# RTL records per unit, None where the unit presents nothing
# =============================================================================
def rtl_records(unit, rows):
    if unit == "ted":
        return [(int(r[2]), int(r[3]), hex_int(r[4]), hex_int(r[5]), int(r[6])) for r in rows if r[0] == "N"]
    if unit == "itp":
        return [(hex_int(r[1]), hex_int(r[2])) for r in rows if r[0] == "B"]
    if unit == "mon":
        return [(int(r[2]), int(r[4]), hex_int(r[5]), int(r[6]), int(r[7]), hex_int(r[8]), int(r[9]))
                for r in rows if r[0] == "M"]
    if unit == "csr":
        return [(int(r[2]), int(r[3]), hex_int(r[4]), int(r[5])) for r in rows if r[0] == "S"]
    out = [r for r in rows if r[0] == "O"]
    if unit == "frame":
        return [(hex_int(r[2]), int(r[3]), int(r[4]), int(r[5]), hex_int(r[6]), hex_int(r[7]), hex_int(r[8]))
                for r in out]
    if unit in ("mimo", "grad"):
        return [(hex_int(r[3]), hex_int(r[4])) if hex_int(r[2]) else None for r in out]
    if unit == "err":
        return [(hex_int(r[2]), hex_int(r[4])) if hex_int(r[3]) else None for r in out]
    return [tuple(hex_int(x) for x in r[3:7]) if hex_int(r[2]) else None for r in out]


def model_records(unit, expect):
    if unit == "err":
        return [None if e is None or e[1] is None else (e[0], e[1]) for e in expect]
    if unit == "csr":
        return [tuple(e[1:5]) for e in expect]
    return [None if e is None else tuple(e) for e in expect]


# =============================================================================
# Alignment
# =============================================================================
def mismatches(model, rtl, offset):
    compared, bad = 0, []
    for index, record in enumerate(model):
        if 0 <= index + offset < len(rtl):
            compared += 1
            if record != rtl[index + offset]:
                bad.append(index)
    return compared, bad


def main():
    parser = argparse.ArgumentParser(description="compare a replay log with the model records")
    parser.add_argument("unit", choices=UNITS)
    parser.add_argument("dir", help="directory with <unit>_expect.pkl and the harness log")
    args = parser.parse_args()

    with open(os.path.join(args.dir, f"{args.unit}_expect.pkl"), "rb") as handle:
        model = model_records(args.unit, pickle.load(handle))
    with open(os.path.join(args.dir, LOGS.get(args.unit, f"{args.unit}_rtl.txt"))) as handle:
        rtl = rtl_records(args.unit, [line.split() for line in handle if line.strip()])

    # The frame harness logs every step, the model only filled ones, so the
    # offset is searched over the whole fill.
    offsets = range(0, max(1, len(rtl) - len(model) + 1)) if args.unit == "frame" else SEARCH
    best = None
    for offset in offsets:
        compared, bad = mismatches(model, rtl, offset)
        score = (compared - len(bad), -len(bad))
        if best is None or score > best[0]:
            best = (score, offset, compared, bad)
        if not bad and compared == len(model):
            break
    _, offset, compared, bad = best

    print(f"{args.unit}: offset {offset}, {compared} records compared")
    if bad:
        first = bad[0]
        print(f"first mismatch at model record {first}")
        print(f"  model {str(model[first])[:160]}")
        print(f"  rtl   {str(rtl[first + offset])[:160]}")
    print(f"{compared - len(bad)} passed, {len(bad)} failed")
    pulses_bad = compare_frame_pulses(args.dir) if args.unit == "frame" else False
    return 1 if bad or not compared or pulses_bad else 0


def compare_frame_pulses(folder):
    """Slip pulses of the harness against the model, by step. Returns True on a mismatch."""
    expect_path = os.path.join(folder, "frame_pulses.txt")
    if not os.path.exists(expect_path):
        print("frame slip pulses: not compared, no frame_pulses.txt from frame_slip_vectors.py")
        return False
    with open(expect_path) as handle:
        model = [(int(f[1]), hex_int(f[2])) for f in (line.split() for line in handle) if f]

    # The pulse is set at the edge of the step that decided the slip, so the
    # harness logs it after that step's edge
    with open(os.path.join(folder, "frame_in.txt")) as handle:
        cycles = [line.split() for line in handle if line.startswith("C ")]
    step_cycles = [cycle for cycle, fields in enumerate(cycles) if hex_int(fields[1])]
    with open(os.path.join(folder, "frame_rtl.txt")) as handle:
        rows = [line.split() for line in handle if line.startswith("P ")]
    rtl = []
    for row in rows:
        cycle = int(row[1])
        before = [index for index, step in enumerate(step_cycles) if step <= cycle]
        rtl.append((before[-1] if before else -1, hex_int(row[2])))
    print(f"frame slip pulses: model {model}, rtl {rtl}")
    if model != rtl:
        print("frame slip pulses: mismatch")
        return True
    return False


if __name__ == "__main__":
    sys.exit(main())
