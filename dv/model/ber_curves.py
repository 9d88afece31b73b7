#!/usr/bin/env python3
# =============================================================================
# ber_curves.py : theoretical AWGN bit error rate of Gray QAM
# =============================================================================

import argparse
import math
import sys

import numpy as np
from scipy.optimize import brentq
from scipy.special import erfc

BITS_PER_SYMBOL = {"qpsk": 2, "16qam": 4, "64qam": 6}


def ber_awgn(fmt, ebn0_db):
    """Exact bit error rate of square Gray-coded M-QAM in AWGN.

    Uses the closed form of Cho and Yoon (IEEE Trans. Commun., 2002), which
    reduces to 0.5*erfc(sqrt(Eb/N0)) for QPSK.
    """
    bits = BITS_PER_SYMBOL[fmt.lower()]
    order = 1 << bits
    side = int(round(math.sqrt(order)))
    ebn0 = 10.0 ** (np.asarray(ebn0_db, dtype=float) / 10.0)
    scale = np.sqrt(3.0 * bits * ebn0 / (2.0 * (order - 1)))

    levels = bits // 2
    total = np.zeros_like(ebn0)
    for k in range(1, levels + 1):
        part = np.zeros_like(ebn0)
        for i in range(int((1 - 2.0 ** -k) * side)):
            weight = (-1) ** int(i * 2 ** (k - 1) / side)
            weight *= 2 ** (k - 1) - int(i * 2 ** (k - 1) / side + 0.5)
            part += weight * erfc((2 * i + 1) * scale)
        total += part / side
    return total / levels


def ebn0_for_ber(fmt, ber):
    """Eb/N0 in dB at which the theoretical curve reaches ber."""
    return brentq(lambda x: float(ber_awgn(fmt, x)) - ber, -5.0, 40.0)


def main():
    parser = argparse.ArgumentParser(description="theoretical AWGN BER of Gray QAM")
    parser.add_argument("--fmt", default="qpsk", choices=sorted(BITS_PER_SYMBOL))
    parser.add_argument("--ebn0", type=float, nargs="*", help="Eb/N0 in dB")
    parser.add_argument("--ber", type=float, help="print the Eb/N0 in dB that reaches this BER")
    args = parser.parse_args()

    if args.ber is not None:
        print(f"{args.fmt} Eb/N0 {ebn0_for_ber(args.fmt, args.ber):.3f} dB at BER {args.ber:.3g}")
    for ebn0 in args.ebn0 or ([] if args.ber is not None else [7.0]):
        print(f"{args.fmt} Eb/N0 {ebn0:.2f} dB BER {float(ber_awgn(args.fmt, ebn0)):.4e}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
