#!/usr/bin/env python3
# =============================================================================
# csr_script.py : commit scenario for tb_csr_replay with model results
# =============================================================================

import argparse
import os
import pickle
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from dl_model.csr import Csr  # noqa: E402
from dl_model.fixed import seq_in  # noqa: E402
from dl_model.params import build  # noqa: E402

# Writes per cycle: taps changes, a commit before superframe lock, a refused
# second commit, and two commits aimed at superframe starts.
WRITES = {
    20:   (0x05C, 0x0C040C00),
    24:   (0x008, 0x00000001),
    30:   (0x008, 0x00000001),
    40:   (0x05C, 0x0C041000),
    400:  (0x008, 0x00000001),
    1000: (0x05C, 0x0C040800),
    1004: (0x008, 0x00000001),
    1100: (0x05C, 0x0C041400),
}


def main():
    parser = argparse.ArgumentParser(description="dl_csr commit scenario")
    parser.add_argument("out_dir")
    parser.add_argument("--cycles", type=int, default=1800)
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    args = parser.parse_args()

    csr = Csr(build(args.build))
    lines = []
    expect = []
    for cycle in range(args.cycles):
        rel = cycle if cycle >= 10 else 0
        sf_valid = cycle >= 300
        sf_seq = (200 + 512 * ((cycle - 200) // 512)) % 65536 if sf_valid else 0
        demap_seq = (rel - 60) % 65536
        start_seq = (rel + 30) % 65536
        if cycle in WRITES:
            lines.append("W %x %x" % WRITES[cycle])
        lines.append(f"C {rel:x} {int(cycle >= 10):x} {int(sf_valid):x} {sf_seq:x} 1 {demap_seq:x} 1 {start_seq:x} 1")

        error = None
        if cycle in WRITES:
            error = csr.write(WRITES[cycle][0], WRITES[cycle][1], 0xF, {"rel": rel, "foe_bank": 0})
        smp_hit = bool(csr.smp_pend and seq_in(start_seq, 1, csr.target))
        csr.end_cycle({"sf_valid": sf_valid, "sf_seq": sf_seq, "rel": rel,
                       "demap_hit": demap_seq, "smp_hit": smp_hit})
        expect.append((cycle, int(csr.pend), int(csr.smp_pend), csr.target, csr.cfg.num_taps, error))

    os.makedirs(args.out_dir, exist_ok=True)
    with open(os.path.join(args.out_dir, "csr_in.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out_dir, "csr_expect.pkl"), "wb") as handle:
        pickle.dump(expect, handle)
    return 0


if __name__ == "__main__":
    sys.exit(main())
