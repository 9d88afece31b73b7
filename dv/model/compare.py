#!/usr/bin/env python3
# =============================================================================
# compare.py : compare RTL output beats and snapshots with the model
# =============================================================================

import argparse
import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.params import LLR_W, SLOT_W  # noqa: E402
from dl_model.vectors import read_beats, read_snapshots  # noqa: E402

BEAT_FIELDS = ("tdata", "tkeep", "tlast", "tuser")


def compare_lists(name, expected, seen, fields, report):
    passed = failed = 0
    for index in range(max(len(expected), len(seen))):
        if index >= len(seen):
            failed += 1
            report(f"{name} {index}: missing, expected {expected[index]}")
            continue
        if index >= len(expected):
            failed += 1
            report(f"{name} {index}: unexpected, seen {seen[index]}")
            continue
        wrong = [f for f in fields if getattr(expected[index], f) != getattr(seen[index], f)]
        if wrong:
            failed += 1
            field = wrong[0]
            report(f"{name} {index}: field {field} expected "
                   f"{getattr(expected[index], field):x} seen {getattr(seen[index], field):x}")
        else:
            passed += 1
    return passed, failed


def compare_signs(run_dir, report):
    """Sign of every LLR on the port against the label of the model's decision."""
    with open(os.path.join(run_dir, "model_labels.txt")) as handle:
        labels = [tuple(int(v, 16) for v in line.split()) for line in handle if line.strip()]
    pairs = []
    for beat in read_beats(os.path.join(run_dir, "beats.txt")):
        for slot in range(beat.tkeep.bit_length()):
            if beat.tkeep >> slot & 1:
                pairs.append((beat.tdata >> (SLOT_W * slot)) & ((1 << SLOT_W) - 1))
    # The model labels every pair it packs, so pairs still in the output
    # FIFO when the run ends have a label and no beat on the port yet
    if len(pairs) > len(labels):
        report(f"signs: {len(pairs)} pairs on the port, {len(labels)} taken by the model")
        return 0, 1
    passed = failed = 0
    for index, (slot, (bits, label)) in enumerate(zip(pairs, labels)):
        signs = 0
        for j in range(2 * bits):
            if slot >> (LLR_W * j + LLR_W - 1) & 1:
                signs |= 1 << j
        if signs == label:
            passed += 1
        else:
            failed += 1
            report(f"signs: pair {index} LLR signs {signs:x}, decision labels {label:x} ({bits} bits)")
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir")
    parser.add_argument("--rerun", action="store_true", help="run the model even if its output exists")
    parser.add_argument("--signs", action="store_true",
                        help="check only the LLR signs on the port against the model's hard decisions")
    args = parser.parse_args()

    model_beats = os.path.join(args.run_dir, "model_beats.txt")
    if args.rerun or not os.path.exists(model_beats):
        runner = os.path.join(os.path.dirname(os.path.abspath(__file__)), "run_model.py")
        status = subprocess.call([sys.executable, runner, args.run_dir])
        if status:
            print("0 passed, 1 failed")
            return 1

    messages = []

    def report(message):
        messages.append(message)

    passed = failed = 0
    if args.signs:
        passed, failed = compare_signs(args.run_dir, report)
        pairs = ()
    else:
        pairs = (
            ("beat", "model_beats.txt", "beats.txt", read_beats, BEAT_FIELDS),
            ("snapshot", "model_snapshots.txt", "snapshots.txt", read_snapshots, ("seq", "taps")),
        )
    for name, model_file, rtl_file, reader, fields in pairs:
        model_path = os.path.join(args.run_dir, model_file)
        rtl_path = os.path.join(args.run_dir, rtl_file)
        if not os.path.exists(rtl_path) and not os.path.exists(model_path):
            continue
        if not os.path.exists(rtl_path) or not os.path.exists(model_path):
            failed += 1
            report(f"{name}: {rtl_file if not os.path.exists(rtl_path) else model_file} is missing")
            continue
        good, bad = compare_lists(name, reader(model_path), reader(rtl_path), fields, report)
        passed += good
        failed += bad

    # A run that leaves nothing to compare is not a match
    if passed == 0 and failed == 0:
        failed = 1
        report("no beats, snapshots or pairs to compare")

    if messages:
        print("first mismatch:", messages[0])
        if len(messages) > 1:
            print(f"({len(messages) - 1} further mismatches)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
