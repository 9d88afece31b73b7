#!/usr/bin/env python3
# =============================================================================
# track.py : rotation tracking of the bit-true equalizer loop
# =============================================================================

import argparse
import math

import numpy as np

from check import Model

# =============================================================================
# Settings
# =============================================================================
CLOCK_HZ = 360e6
AMPLITUDE = 128
NOISE_RMS = 4.0
START_ANGLE = 0.3


def parse():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rate", type=float, default=1e5, help="S3 rotation in rad/s")
    parser.add_argument("--mu", type=int, default=13)
    parser.add_argument("--samp", type=int, default=8)
    parser.add_argument("--taps", type=int, default=16)
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--seed", type=int, default=3)
    return parser.parse_args()


# =============================================================================
# Stream through a rotating Jones matrix
# =============================================================================


def make_stream(model, args, rng):
    symbols_per_block = model.sym
    count = args.blocks * symbols_per_block + 64
    step = args.rate / (symbols_per_block * CLOCK_HZ)
    sent = (rng.choice([-AMPLITUDE, AMPLITUDE], size=(2, count))
            + 1j * rng.choice([-AMPLITUDE, AMPLITUDE], size=(2, count)))
    angle = START_ANGLE + step * np.arange(count)
    cosine, sine = np.cos(angle), np.sin(angle)
    samples = np.zeros((2, 2 * count), dtype=complex)
    samples[0, 0::2] = cosine * sent[0] - sine * sent[1]
    samples[1, 0::2] = sine * sent[0] + cosine * sent[1]
    samples[:, 1:-1:2] = (samples[:, 0:-2:2] + samples[:, 2::2]) / 2
    samples += rng.normal(0, NOISE_RMS, samples.shape) + 1j * rng.normal(0, NOISE_RMS, samples.shape)
    real = np.clip(np.round(samples.real), -512, 511).astype(np.int64)
    imag = np.clip(np.round(samples.imag), -512, 511).astype(np.int64)
    return sent, angle, real, imag


class Block:
    pass


# =============================================================================
# Closed loop with the update delay of the full build
# =============================================================================


def main():
    args = parse()
    model = Model([64, 24, 56, 88, 6, 36, 6, 8])
    rng = np.random.default_rng(args.seed)
    sent, angle, real, imag = make_stream(model, args, rng)
    lanes, symbols = model.lanes, model.sym

    blocks = []
    for b in range(args.blocks):
        block = Block()
        block.shift = 0
        block.data = np.stack([real[:, b * lanes:(b + 1) * lanes], imag[:, b * lanes:(b + 1) * lanes]])
        block.dropped = np.zeros((2, 2, 2), dtype=np.int64)
        blocks.append(block)
    windows = model.windows(blocks)

    cfg = dict(num_taps=args.taps, num_samp=args.samp, mu_shift=args.mu, leak_en=0, leak_shift=0,
               eq_freeze=0, cma_radius=2 * AMPLITUDE * AMPLITUDE // 64)
    acc = np.zeros((2, 2, 2, model.max_taps), dtype=np.int64)
    acc[0, 0, 0, model.centre] = 256 << 14
    acc[0, 1, 1, model.centre] = 256 << 14
    banks = {}
    errors = {}
    outputs = {}

    for q in range(args.blocks - 1):
        bank = banks.get(q, model.taps(acc))
        outputs[q] = model.mimo(windows[q], bank, args.taps)
        errors[q] = model.error(outputs[q], cfg["cma_radius"], np.zeros((2, symbols), np.int64))
        n = q + 1 - model.delay
        if n >= 0:
            acc = model.update(acc, model.gradient(windows[n], errors[n], cfg), cfg)
        banks[q + 1] = model.taps(acc)

        # Crosstalk from a least-squares fit of eight blocks to the sent symbols
        if q % 500 == 499:
            first = q - 7
            crosstalk = []
            for i in range(2):
                seen = np.concatenate([outputs[k][0, i] + 1j * outputs[k][1, i] for k in range(first, q + 1)])
                span = slice(first * symbols, first * symbols + len(seen))
                basis = np.stack([sent[0, span], sent[1, span]], axis=1)
                fit, *_ = np.linalg.lstsq(basis, seen, rcond=None)
                crosstalk.append(abs(fit[1 - i]) / abs(fit[i]))
            print(f"block {q:6d} angle {angle[q * symbols]:.3f} rad "
                  f"crosstalk {crosstalk[0]:.4f} {crosstalk[1]:.4f} rad "
                  f"mean |e| {np.abs(errors[q]).mean():.1f}")


if __name__ == "__main__":
    main()
