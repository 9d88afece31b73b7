#!/usr/bin/env python3
# =============================================================================
# track_ber.py : BER rise of the equalizer loop under rotation
# =============================================================================

import argparse
import math
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from check import Model

# =============================================================================
# Settings
# =============================================================================
CLOCK_HZ = 360e6
ROLLOFF = 0.25
RRC_SPAN = 16
START_ANGLE = 0.3
INPUT_RMS = 64.0
QPSK_RADIUS = 512
FULL_HEADER = [64, 24, 52, 88, 6, 36, 6, 8]


# Points of the study, each measured at rest and at 100 krad/s
STUDY = [
    *[f"--seed {seed}" for seed in (1, 2, 3, 4, 5)],
    "--delay 36", "--delay 26", *[f"--delay 8 --seed {seed}" for seed in (1, 2, 3)], "--delay 68",
    *[f"--mu 11 --seed {seed}" for seed in (1, 2, 3)], "--mu 9",
    *[f"--delay 26 --mu 9 --seed {seed}" for seed in (1, 2, 3)], "--delay 20 --mu 9",
    "--norm exact", "--samp 13", "--samp 13 --norm exact", "--samp 16",
    *[f"--samp 32 --seed {seed}" for seed in (1, 2, 3)],
    "--norm symbols", "--norm symbols --seed 2", "--samp 32 --norm symbols",
    *[f"--velocity-shift 9 --seed {seed}" for seed in (1, 2, 3)], "--velocity-shift 9 --samp 32",
    "--velocity-shift 8", "--velocity-shift 10", "--velocity-shift 11",
]


def parse(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--delay", type=int, default=52, help="update delay D in blocks")
    parser.add_argument("--mu", type=int, default=10)
    parser.add_argument("--samp", type=int, default=8)
    parser.add_argument("--taps", type=int, default=8)
    parser.add_argument("--norm", default="design", choices=["design", "exact", "symbols"],
                        help="NORM table, exact 1/N_samp, or 1/S")
    parser.add_argument("--ebn0", type=float, default=7.0)
    parser.add_argument("--rate", type=float, default=1e5, help="S3 rotation in rad/s")
    parser.add_argument("--blocks", type=int, default=40000)
    parser.add_argument("--rotate-at", type=int, default=3000, help="first rotating block")
    parser.add_argument("--settle", type=int, default=1000, help="blocks skipped after rotate-at")
    parser.add_argument("--chunk", type=int, default=32, help="blocks per phase and gain fit")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--velocity-shift", type=int, default=0,
                        help="second-order tap term with this shift, 0 for the design loop")
    parser.add_argument("--study", action="store_true", help="run every point of the study, two at a time")
    return parser.parse_args(argv)


# =============================================================================
# Stimulus
# =============================================================================


def rrc_pulse():
    time_sym = (np.arange(4 * RRC_SPAN + 1) - 2 * RRC_SPAN) / 2.0
    pulse = np.zeros_like(time_sym)
    edge = 1.0 / (4.0 * ROLLOFF)
    for n, t in enumerate(time_sym):
        if abs(t) < 1e-12:
            pulse[n] = 1.0 - ROLLOFF + 4.0 * ROLLOFF / math.pi
        elif abs(abs(t) - edge) < 1e-9:
            pulse[n] = ROLLOFF / math.sqrt(2.0) * ((1.0 + 2.0 / math.pi) * math.sin(math.pi * edge)
                                                   + (1.0 - 2.0 / math.pi) * math.cos(math.pi * edge))
        else:
            pulse[n] = ((math.sin(math.pi * t * (1.0 - ROLLOFF))
                         + 4.0 * ROLLOFF * t * math.cos(math.pi * t * (1.0 + ROLLOFF)))
                        / (math.pi * t * (1.0 - (4.0 * ROLLOFF * t) ** 2)))
    return pulse / np.sqrt((pulse * pulse).sum())


def make_stream(args, count, rate):
    """QPSK through a Jones rotation, white noise at two samples per symbol."""
    rng = np.random.default_rng(args.seed)
    sent = (rng.choice([-1.0, 1.0], size=(2, count)) + 1j * rng.choice([-1.0, 1.0], size=(2, count)))
    sent /= math.sqrt(2.0)
    pulse = rrc_pulse()
    upsampled = np.zeros((2, 2 * count), dtype=complex)
    upsampled[:, 0::2] = sent
    shaped = np.stack([np.convolve(upsampled[p], pulse)[2 * RRC_SPAN:2 * RRC_SPAN + 2 * count]
                       for p in range(2)])
    snr = 10.0 ** ((args.ebn0 + 10.0 * math.log10(2.0)) / 10.0)
    noise = (rng.normal(0.0, 1.0, shaped.shape) + 1j * rng.normal(0.0, 1.0, shaped.shape))
    noise *= math.sqrt(0.5 / snr)

    # Jones angle steps rate / (2 * symbol rate) per sample, as in the testbench fiber
    sample = np.arange(2 * count)
    start = 2 * args.rotate_at * 32
    angle = START_ANGLE + np.where(sample >= start, (sample - start) * rate / (64.0 * CLOCK_HZ), 0.0)
    cosine, sine = np.cos(angle), np.sin(angle)
    rx = np.stack([cosine * shaped[0] - sine * shaped[1], sine * shaped[0] + cosine * shaped[1]]) + noise

    rx *= INPUT_RMS / math.sqrt(np.mean(np.abs(rx[:, :20000]) ** 2))
    real = np.clip(np.round(rx.real), -512, 511).astype(np.int64)
    imag = np.clip(np.round(rx.imag), -512, 511).astype(np.int64)
    return sent, real, imag


class Block:
    pass


# =============================================================================
# Closed loop
# =============================================================================


def scaled_gradient(model, window, error, cfg, args):
    if args.norm == "design":
        return model.gradient(window, error, cfg)

    # Raw sum through the NORM path with a unit factor, then the chosen divisor
    lanes, _ = model.lanes_used(args.samp)
    saved = model.lanes_used
    model.lanes_used = lambda _n: (lanes, 2048)
    raw = model.gradient(window, error, dict(cfg, mu_shift=14))
    model.lanes_used = saved
    divisor = lanes.sum() if args.norm == "exact" else model.sym
    delta = np.round(raw / divisor * 2.0 ** (14 - args.mu)).astype(np.int64)
    return np.clip(delta, -(1 << 23), (1 << 23) - 1)


def run_loop(args, rate):
    header = list(FULL_HEADER)
    header[2] = args.delay
    model = Model(header)
    lanes, symbols = model.lanes, model.sym
    sent, real, imag = make_stream(args, args.blocks * symbols + 64, rate)

    blocks = []
    for b in range(args.blocks):
        block = Block()
        block.shift = 0
        block.data = np.stack([real[:, b * lanes:(b + 1) * lanes], imag[:, b * lanes:(b + 1) * lanes]])
        block.dropped = np.zeros((2, 2, 2), dtype=np.int64)
        blocks.append(block)
    windows = model.windows(blocks)

    cfg = dict(num_taps=args.taps, num_samp=args.samp, mu_shift=args.mu, leak_en=0, leak_shift=0,
               eq_freeze=0, cma_radius=QPSK_RADIUS)
    acc = np.zeros((2, 2, 2, model.max_taps), dtype=np.int64)
    acc[0, 0, 0, model.centre] = 256 << 14
    acc[0, 1, 1, model.centre] = 256 << 14
    velocity = np.zeros_like(acc)
    theta = np.zeros((2, symbols), np.int64)
    banks = {}
    errors = {}
    outputs = np.zeros((args.blocks, 2, symbols), dtype=complex)

    for q in range(args.blocks - 1):
        bank = banks.pop(q, model.taps(acc))
        y = model.mimo(windows[q], bank, args.taps)
        outputs[q] = y[0] + 1j * y[1]
        errors[q] = model.error(y, QPSK_RADIUS, theta)
        n = q + 1 - model.delay
        if n >= 0:
            delta = scaled_gradient(model, windows[n], errors.pop(n), cfg, args)

            # Velocity term of a type-2 loop, which the design does not have
            if args.velocity_shift:
                velocity = velocity + (delta >> args.velocity_shift)
                delta = delta + velocity
            acc = model.update(acc, delta, cfg)
        banks[q + 1] = model.taps(acc)
    return sent, outputs


# =============================================================================
# Scoring
# =============================================================================


def symbol_offset(sent, outputs, at):
    best, offset = 0.0, 0
    seen = outputs[at:at + 16, 0].reshape(-1)
    for trial in range(-40, 41):
        index = np.arange(at * 32, (at + 16) * 32) - trial
        value = max(abs(np.vdot(sent[p, index], seen)) for p in range(2))
        if value > best:
            best, offset = value, trial
    return offset


def score(args, sent, outputs, offset):
    """Bit errors and MSE after a complex gain fit per chunk, as an ideal carrier recovery."""
    first, last = args.rotate_at + args.settle, args.blocks - 2
    bits = errors = 0
    square = 0.0
    for c0 in range(first, last, args.chunk):
        c1 = min(c0 + args.chunk, last)
        index = np.arange(c0 * 32, c1 * 32) - offset
        for i in range(2):
            seen = outputs[c0:c1, i].reshape(-1)
            fits = [np.vdot(sent[p, index], seen) / np.vdot(sent[p, index], sent[p, index]) for p in range(2)]
            p = int(np.argmax(np.abs(fits)))
            z = seen / fits[p]
            ref = sent[p, index]
            bits += 2 * len(z)
            errors += int((np.sign(z.real) != np.sign(ref.real)).sum() + (np.sign(z.imag) != np.sign(ref.imag)).sum())
            square += float(np.sum(np.abs(z - ref) ** 2))
    return errors, bits, square / (bits / 2)


def gauss_ber(mse):
    return 0.5 * math.erfc(math.sqrt(1.0 / mse) / math.sqrt(2.0))


# =============================================================================
# Main
# =============================================================================


def measure(args):
    start = time.time()
    sent, rest = run_loop(args, 0.0)
    offset = symbol_offset(sent, rest, args.rotate_at - 100)
    rest_errors, bits, rest_mse = score(args, sent, rest, offset)
    sent, moving = run_loop(args, args.rate)
    moving_errors, _, moving_mse = score(args, sent, moving, offset)

    ber_rise = 100.0 * (moving_errors / rest_errors - 1.0)
    mse_rise = 100.0 * (gauss_ber(moving_mse) / gauss_ber(rest_mse) - 1.0)
    return (f"D {args.delay} mu {args.mu} nsamp {args.samp} taps {args.taps} norm {args.norm} "
          f"velocity {args.velocity_shift} seed {args.seed}: {bits} bits, BER {rest_errors / bits:.3e} at rest, "
          f"{moving_errors / bits:.3e} at {args.rate:.0f} rad/s, rise {ber_rise:+.1f} %, "
          f"MSE {rest_mse:.5f} / {moving_mse:.5f}, rise from MSE {mse_rise:+.1f} % "
          f"({time.time() - start:.0f} s)")


def main():
    args = parse()
    if not args.study:
        print(measure(args), flush=True)
        return
    with ProcessPoolExecutor(max_workers=2) as pool:
        for line in pool.map(measure, [parse(point.split()) for point in STUDY]):
            print(line, flush=True)


if __name__ == "__main__":
    main()
