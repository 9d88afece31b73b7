#!/usr/bin/env python3
# =============================================================================
# frame_errors.py : bit errors of model beats per counted window
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model.params import LLR_W, SLOT_W  # noqa: E402
from dl_model.vectors import read_beats  # noqa: E402

USER_ABORT = 2

# A model superframe is matched to one of the next few logged superframes,
# and to none when more than this share of its bits is wrong
SEARCH_AHEAD = 6
UNRELATED    = 0.25


def superframes(beats):
    """(aborted, slots) of every superframe on the port, in order."""
    frames = []
    slots = []
    for beat in beats:
        for slot in range(beat.tkeep.bit_length()):
            if beat.tkeep >> slot & 1:
                slots.append((beat.tdata >> (SLOT_W * slot)) & ((1 << SLOT_W) - 1))
        if beat.tlast:
            frames.append((bool(beat.tuser >> USER_ABORT & 1), slots))
            slots = []
    return frames


def hard_pair(slot, bits):
    """Hard decisions of a slot, bit j set for a negative LLR j."""
    value = 0
    for j in range(2 * bits):
        if slot >> (LLR_W * j + LLR_W - 1) & 1:
            value |= 1 << j
    return value


def wrong_bits(slots, data, bits):
    return sum(bin(hard_pair(slot, bits) ^ sent).count("1") for slot, sent in zip(slots, data))


def match(records, frames):
    """Errors of the model per logged superframe, and the model superframes left unmatched."""
    logged = [i for i, record in enumerate(records) if record[0] == "F"]
    errors = {}
    position = 0
    unmatched = 0
    for aborted, slots in frames:
        if aborted:
            continue
        best = None
        for j in range(position, min(position + SEARCH_AHEAD, len(logged))):
            record = records[logged[j]]
            bits = int(record[3])
            data = [int(word, 16) for word in record[8:]]
            if len(data) != len(slots):
                continue
            wrong = wrong_bits(slots, data, bits)
            if best is None or wrong < best[0]:
                best = (wrong, j, bits)
        if best is None or best[0] > UNRELATED * 2 * best[2] * len(slots):
            unmatched += 1
            continue
        errors[logged[best[1]]] = best[0]
        position = best[1] + 1
    return errors, unmatched


def main():
    parser = argparse.ArgumentParser(description="bit errors of a beats file per counted window")
    parser.add_argument("run_dir")
    parser.add_argument("--beats", default="model_beats.txt", help="beats file in the run folder")
    args = parser.parse_args()

    with open(os.path.join(args.run_dir, "frames.txt")) as handle:
        records = [line.split() for line in handle if line.strip()]
    frames = superframes(read_beats(os.path.join(args.run_dir, args.beats)))
    errors, unmatched = match(records, frames)

    # A window holds the last logged superframes whose bits add up to its own
    counted = []
    for index, record in enumerate(records):
        if record[0] == "F":
            counted.append((int(record[4]), errors.get(index), int(record[5])))
            continue
        if record[0] != "M":
            continue
        label, bits, testbench_errors = record[1], int(record[2]), int(record[3])
        total = logged_errors = model_errors = missing = 0
        k = len(counted)
        while total < bits and k > 0:
            k -= 1
            logged_wrong, model_wrong, count = counted[k]
            total += count
            logged_errors += logged_wrong
            model_errors += model_wrong or 0
            missing += model_wrong is None
        note = f", {missing} not delivered" if missing else ""
        if total != bits or logged_errors != testbench_errors:
            note += ", window not found"
        print(f"{label}: {model_errors} bit errors in {bits} bits over {len(counted) - k} superframes "
              f"(testbench {testbench_errors}{note})")
    print(f"{len(frames)} superframes in the beats file, {unmatched} not matched to a logged one")
    return 0


if __name__ == "__main__":
    sys.exit(main())
