#!/usr/bin/env python3
# =============================================================================
# qam_float.py : floating-point blind phase search, RDE and DD-LMS
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ber_curves import ebn0_for_ber  # noqa: E402
from float_model import Constellation  # noqa: E402

QUARTER = math.pi / 2


# =============================================================================
# Constellation helpers
# =============================================================================
def grid_points(const):
    levels = const.levels * const.scale
    return (levels[:, None] + 1j * levels[None, :]).ravel()


def ring_radii(const):
    """Distinct radii of the points, smallest first."""
    squared = np.unique(np.round(np.abs(grid_points(const)) ** 2 / const.scale ** 2).astype(np.int64))
    return np.sqrt(squared) * const.scale


def decide(const, z):
    """Nearest grid point per rail."""
    side = 1 << const.dim_bits
    top = side - 1

    def rail(v):
        index = np.clip(np.floor((v / const.scale + top) / 2 + 0.5), 0, top)
        return (2 * index - top) * const.scale

    return rail(z.real) + 1j * rail(z.imag)


# =============================================================================
# Blind phase search
# =============================================================================
def bps(y, const, window, phases=32):
    """Estimate per symbol on a sliding window n-W/2 .. n+W/2-1, unwrapped.

    Returns the corrected symbols and the phase in radians.
    """
    half = window // 2
    test = (np.arange(phases) / phases - 0.5) * QUARTER
    count = y.shape[-1]
    rotated = y[..., None, :] * np.exp(-1j * test)[:, None]
    distance = np.abs(rotated - decide(const, rotated)) ** 2
    padded = np.concatenate([np.zeros(distance.shape[:-1] + (half + 1,)), distance,
                             np.zeros(distance.shape[:-1] + (half,))], axis=-1)
    csum = np.cumsum(padded, axis=-1)
    n = np.arange(count) + half + 1
    total = csum[..., n + half - 1] - csum[..., n - half - 1]
    raw = test[np.argmin(total, axis=-2)]
    phase = unwrap_quarter(raw)
    return y * np.exp(-1j * phase), phase


def unwrap_quarter(raw):
    step = np.diff(raw, axis=-1, prepend=np.zeros(raw.shape[:-1] + (1,)))
    jumps = np.where(step >= QUARTER / 2, -1, np.where(step < -QUARTER / 2, 1, 0))
    return raw + QUARTER * np.cumsum(jumps, axis=-1)


def phase_error_rms(estimate, true):
    """RMS error after the one quarter-turn offset that fits best."""
    error = estimate - true
    offset = QUARTER * np.round(np.median(error) / QUARTER)
    wrapped = np.angle(np.exp(1j * (error - offset)))
    return float(np.sqrt(np.mean(wrapped ** 2)))


# =============================================================================
# Equalizer errors, rotated back by the carrier phase
# =============================================================================
def rde_error(r, const, theta):
    radii = ring_radii(const)
    power = np.abs(r) ** 2
    nearest = radii[np.argmin(np.abs(np.abs(r)[..., None] - radii), axis=-1)]
    return r * (power - nearest ** 2) * np.exp(1j * theta)


def dd_error(r, const, theta):
    return (r - decide(const, r)) * np.exp(1j * theta)


def cma_error(r, const, theta):
    return r * (np.abs(r) ** 2 - const.radius_cma) * np.exp(1j * theta)


# =============================================================================
# Symbol channel: AWGN and laser phase noise
# =============================================================================
def symbol_channel(fmt, count, ebn0_db, linewidth_symbols, rng, pols=2):
    """Unit-power symbols, their bits, the received symbols and the phase."""
    const = Constellation(fmt)
    bits = rng.integers(0, 2, size=(pols, count, const.bits))
    sent = const.map(bits)
    steps = rng.normal(0, math.sqrt(2 * math.pi * linewidth_symbols), size=(pols, count))
    phase = np.cumsum(steps, axis=-1) + rng.uniform(-math.pi, math.pi, size=(pols, 1))
    esn0 = 10 ** (ebn0_db / 10) * const.bits
    sigma = math.sqrt(1 / esn0 / 2)
    noise = sigma * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
    return const, bits, sent, sent * np.exp(1j * phase) + noise, phase


def bit_errors(const, r, bits):
    """Bit errors after the quarter turn per polarization that fits its first 256 symbols."""
    errors = 0
    for pol in range(r.shape[0]):
        counts = []
        for quarter in range(4):
            turned = r[pol] * np.exp(-1j * QUARTER * quarter)
            counts.append(int(np.sum(const.decide(turned[:256]) != bits[pol, :256])))
        turned = r[pol] * np.exp(-1j * QUARTER * int(np.argmin(counts)))
        errors += int(np.sum(const.decide(turned) != bits[pol]))
    return errors, int(bits.size)


def main():
    parser = argparse.ArgumentParser(description="floating-point blind phase search")
    parser.add_argument("--fmt", default="16qam", choices=("16qam", "64qam"))
    parser.add_argument("--window", type=int, default=32)
    parser.add_argument("--linewidth", type=float, default=1e-4, help="linewidth times symbol period")
    parser.add_argument("--symbols", type=int, default=1 << 17)
    parser.add_argument("--ebn0", type=float, help="Eb/N0 in dB (default: BER 1e-3 in AWGN)")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    ebn0 = args.ebn0 if args.ebn0 is not None else ebn0_for_ber(args.fmt, 1e-3)
    rng = np.random.default_rng(args.seed)
    const, bits, _, received, phase = symbol_channel(args.fmt, args.symbols, ebn0, args.linewidth, rng)
    corrected, estimate = bps(received, const, args.window)
    errors, total = bit_errors(const, corrected, bits)
    rms = np.mean([phase_error_rms(estimate[p], phase[p]) for p in range(2)])
    print(f"{args.fmt} Eb/N0 {ebn0:.2f} dB W {args.window}: phase error {math.degrees(rms):.2f} deg rms, "
          f"BER {errors / total:.3e} ({errors} in {total} bits)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
