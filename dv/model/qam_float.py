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
from dl_model import cpr as cpr_model  # noqa: E402
from dl_model.config import Config  # noqa: E402
from dl_model.fixed import sat  # noqa: E402
from dl_model import foe as foe_model  # noqa: E402
from dl_model.foe import MARK_DATA, FoeOut  # noqa: E402
from dl_model.interp import Block  # noqa: E402
from dl_model.params import SYM_W, build  # noqa: E402
from dl_model.qam import GRID  # noqa: E402
from float_model import Constellation  # noqa: E402

FORMAT_CODES = {"qpsk": 0, "16qam": 1, "64qam": 2}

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
def bps(y, const, window, phases=32, known=None):
    """Estimate per symbol on a sliding window n-W/2 .. n+W/2-1, unwrapped.

    known, when given, marks the header and pilot symbols, whose distance is
    taken to the unit ring. Returns the corrected symbols and the phase in
    radians.
    """
    half = window // 2
    test = (np.arange(phases) / phases - 0.5) * QUARTER
    count = y.shape[-1]
    rotated = y[..., None, :] * np.exp(-1j * test)[:, None]
    decided = decide(const, rotated)
    if known is not None:
        decided = np.where(known[..., None, :], const.ring_decide(rotated), decided)
    distance = np.abs(rotated - decided) ** 2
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
def symbol_channel(fmt, count, ebn0_db, linewidth_symbols, rng, pols=2, start=None):
    """Unit-power symbols, their bits, the received symbols and the phase.

    The phase starts at start radians, or anywhere when start is None.
    """
    const = Constellation(fmt)
    bits = const.random_bits(rng, (pols, count))
    sent = const.map(bits)
    steps = rng.normal(0, math.sqrt(2 * math.pi * linewidth_symbols), size=(pols, count))
    offset = rng.uniform(-math.pi, math.pi, size=(pols, 1)) if start is None else start
    phase = np.cumsum(steps, axis=-1) + offset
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


# =============================================================================
# Bit-true search on the same symbols
# =============================================================================
def fixed_bps(received, const, fmt, window, build_name="full"):
    """Run the dl_cpr model on received symbols scaled to the grid of the format.

    Returns the corrected symbols at unit scale and the phase in radians.
    """
    sizes = build(build_name)
    step = GRID[FORMAT_CODES[fmt]][1]
    scaled = received / const.scale * step
    x = sat(np.floor(np.stack([scaled.real, scaled.imag], axis=-1) + 0.5).astype(np.int64), SYM_W)
    symbols = sizes.symbols
    blocks = x.shape[1] // symbols
    cfg = Config(fmt=FORMAT_CODES[fmt], cpr_window=window, cpr_bps=1)
    model = cpr_model.Cpr(sizes)
    zeros = np.zeros((2, symbols), dtype=np.int64)
    outputs = []
    for b in range(blocks + sizes.lat_cpr):
        step_in = None
        if b < blocks:
            lanes = slice(b * symbols, (b + 1) * symbols)
            step_in = FoeOut(b, Block(b), x[:, lanes], zeros + MARK_DATA, zeros, zeros[0], True)
        out = model.step(step_in, cfg)
        if out is not None and out.live:
            outputs.append(out)
    r = np.concatenate([o.r for o in outputs], axis=1)
    theta = np.concatenate([o.theta for o in outputs], axis=1)
    return (r[..., 0] + 1j * r[..., 1]) * const.scale / step, theta * 2 * math.pi / 65536


def scaled_levels(fmt, scale):
    """Integer levels and thresholds of the grid at full scale over 2^scale."""
    levels, step = GRID[fmt]
    ideal = (2 * np.arange(levels) - levels + 1) * step / (1 << scale)
    values = np.floor(ideal + 0.5).astype(np.int64)
    thresholds = -((-(values[:-1] + values[1:])) // 2)
    return values, thresholds


def search_variant(z_bits=8, scale=2):
    """The search distances with other word lengths, for comparison only.

    scale 2 reduces the symbol to a quarter scale as specified. scale 1 keeps
    half scale, on levels rounded at half scale, and halves the rail error
    before the clip, so the distance word is that of the quarter scale.
    """
    def distances(x, fmt, mark=None):
        z = sat(cpr_model.rnd(x, scale), z_bits)
        b = np.arange(cpr_model.TEST_PHASES)
        k = np.abs(b - 16)
        s = np.where(b >= 16, 1, -1) * cpr_model.BPS_SIN[k]
        c = cpr_model.BPS_COS[k]
        re, im = z[..., 0, None], z[..., 1, None]
        values, thresholds = scaled_levels(fmt, scale)
        known = None
        if mark is not None:
            mark = np.asarray(mark)
            known = ((mark == cpr_model.MARK_HEADER) | (mark == cpr_model.MARK_PILOT))[..., None]
        total = 0
        for u in (cpr_model.rnd(re * c + im * s, 7), cpr_model.rnd(im * c - re * s, 7)):
            level = values[np.sum(u[..., None] >= thresholds, axis=-1)]
            if known is not None:
                level = np.where(known, np.where(u >= 0, 128 >> scale, -(128 >> scale)), level)
            total = total + np.minimum(np.abs(u - level) >> (2 - scale), cpr_model.DIST_LIMIT) ** 2
        return total
    return distances


VARIANTS = {
    "spec": cpr_model.search_distances,
    "half": search_variant(scale=1),
    "half z9": search_variant(z_bits=9, scale=1),
}


def snr_db(corrected, sent):
    """Signal to error power after the quarter turn per polarization that fits."""
    values = []
    for pol in range(sent.shape[0]):
        errors = [np.mean(np.abs(corrected[pol] * np.exp(-1j * QUARTER * q) - sent[pol]) ** 2) for q in range(4)]
        values.append(np.mean(np.abs(sent[pol]) ** 2) / min(errors))
    return 10 * math.log10(np.mean(values))


def judge(fmt, window, linewidth, count, seed, ebn0=None, variants=None, start=None):
    ebn0 = ebn0 if ebn0 is not None else ebn0_for_ber(fmt, 1e-3)
    rng = np.random.default_rng(seed)
    const, bits, sent, received, phase = symbol_channel(fmt, count, ebn0, linewidth, rng, start=start)
    rows = []
    corrected, estimate = bps(received, const, window)
    rows.append(("float", corrected, estimate))
    for name, distances in (variants or {"spec": cpr_model.search_distances}).items():
        saved = cpr_model.search_distances
        cpr_model.search_distances = distances
        try:
            corrected, estimate = fixed_bps(received, const, fmt, window)
        finally:
            cpr_model.search_distances = saved
        rows.append((name, corrected, estimate))
    results = []
    for name, corrected, estimate in rows:
        used = corrected.shape[1]
        errors, total = bit_errors(const, corrected, bits[:, :used])
        rms = np.mean([phase_error_rms(estimate[p], phase[p, :used]) for p in range(2)])
        results.append((name, math.degrees(rms), snr_db(corrected, sent[:, :used]), errors / total))
    return ebn0, results


def add_search_write(run_dir, window=32):
    """Write CPR with the search bit ahead of the pilot bank write of input.txt."""
    path = os.path.join(run_dir, "input.txt")
    with open(path) as handle:
        lines = handle.read().split("\n")
    at = next(k for k, line in enumerate(lines) if line.startswith("W 07c "))
    lines[at:at] = [f"W 074 {0x100 | window:08x} f", "G", "G"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


# =============================================================================
# Floating-point chain on the link of the reduced-build QAM test
# =============================================================================
# Link of top_qam the testbench fiber starts at: Jones rotation and carrier
# phase at their start values, no dispersion, DGD or phase noise
TOP_ANGLE = 0.3
TOP_PHASE = 0.7


def top_link(run_dir, fmt, ebn0_db, bits, seed, taps, mu_shift):
    """Reduced-build sample file of the QAM test and the float BER at taps taps."""
    import float_model as fm
    import penalty
    from ber_curves import BITS_PER_SYMBOL, ber_awgn

    sizes = build("reduced")
    frame = fm.FrameFormat(16, 12)
    data_bits = int(np.sum(frame.marks() == 0)) * 2 * BITS_PER_SYMBOL[fmt]
    frames = bits // data_bits + TOP_SETTLE_FRAMES
    original = fm.channel

    def channel(tx, fiber, fmt_name, rng, sps=2):
        x = tx.samples
        cos, sin = math.cos(TOP_ANGLE), math.sin(TOP_ANGLE)
        tx.samples = np.stack([cos * x[0] - sin * x[1], sin * x[0] + cos * x[1]]) * np.exp(1j * TOP_PHASE)
        return original(tx, fiber, fmt_name, rng, sps)

    const = Constellation(fmt)
    fm.channel = channel
    try:
        symbols = fm.write_input(run_dir, lanes=sizes.lanes, frames=frames, ebn0_db=ebn0_db, seed=seed,
                                 pilot_period=16, pilot_groups=12, num_taps=taps, num_samp=sizes.symbols,
                                 mu_shift=mu_shift, rms_lsb=32.0, fmt=fmt,
                                 cma_radius=const.radius_register(frame))
    finally:
        fm.channel = original
    cycles, _ = penalty.read_input(os.path.join(run_dir, "input.txt"))
    samples = penalty.input_samples(cycles, sizes.lanes)
    cfg = fm.RxConfig(fmt=fmt, lanes=sizes.lanes, num_taps=taps, num_samp=sizes.symbols, mu_shift=mu_shift,
                      update_delay=sizes.upd_delay, foe_delay=foe_model.NCO_DELAY, frame=frame,
                      cma_radius=const.radius_register(frame))
    scorer = fm.Scorer(symbols, fmt, frame)
    counts = scorer.errors_by_frame(penalty.qam_receive(samples, cfg, symbols))
    errors, total = fm.total(counts, range(TOP_SETTLE_FRAMES, scorer.frames))
    return errors, total, float(ber_awgn(fmt, ebn0_db)), float(ber_awgn(fmt, ebn0_db - TOP_PENALTY_DB))


# Superframes left out of the count, past tracking in the reduced build, and
# the margin of the test's bound below the AWGN curve
TOP_SETTLE_FRAMES = 120
TOP_PENALTY_DB    = 1.5


def main():
    parser = argparse.ArgumentParser(description="floating-point blind phase search against the bit-true model")
    parser.add_argument("--fmt", default="16qam", choices=("16qam", "64qam"))
    parser.add_argument("--window", type=int, default=32)
    parser.add_argument("--linewidth", type=float, default=1e-4, help="linewidth times symbol period")
    parser.add_argument("--symbols", type=int, default=1 << 17)
    parser.add_argument("--ebn0", type=float, help="Eb/N0 in dB (default: BER 1e-3 in AWGN)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--phase", type=float, help="start phase in degrees (default: random)")
    parser.add_argument("--float-only", action="store_true")
    parser.add_argument("--variants", action="store_true",
                        help="also run the search at half scale with an 8-bit and a 9-bit reduced symbol")
    parser.add_argument("--bps-input", metavar="DIR", help="add the CPR.BPS write to DIR/input.txt and stop")
    parser.add_argument("--top-link", metavar="DIR",
                        help="run the float chain on the link of the reduced-build QAM test, written to DIR")
    parser.add_argument("--taps", type=int, default=8, help="equalizer taps of --top-link")
    parser.add_argument("--bits", type=int, default=1 << 20, help="counted bits of --top-link")
    parser.add_argument("--mu", type=int, default=11, help="step shift of --top-link")
    args = parser.parse_args()

    if args.top_link:
        ebn0 = args.ebn0 if args.ebn0 is not None else 14.8
        errors, total, awgn, bound = top_link(args.top_link, args.fmt, ebn0, args.bits, args.seed, args.taps, args.mu)
        ber = errors / max(1, total)
        print(f"{args.fmt} reduced link, Eb/N0 {ebn0:.2f} dB, {args.taps} taps, step shift {args.mu}: float BER "
              f"{ber:.3e} ({errors} in {total} bits), AWGN {awgn:.3e}, test bound {bound:.3e} "
              f"({'met' if ber <= bound else 'missed'})")
        return 0 if total and ber <= bound else 1

    if args.bps_input:
        add_search_write(args.bps_input, args.window)
        return 0

    if args.float_only:
        ebn0 = args.ebn0 if args.ebn0 is not None else ebn0_for_ber(args.fmt, 1e-3)
        rng = np.random.default_rng(args.seed)
        const, bits, _, received, phase = symbol_channel(args.fmt, args.symbols, ebn0, args.linewidth, rng)
        corrected, estimate = bps(received, const, args.window)
        errors, total = bit_errors(const, corrected, bits)
        rms = np.mean([phase_error_rms(estimate[p], phase[p]) for p in range(2)])
        print(f"{args.fmt} Eb/N0 {ebn0:.2f} dB W {args.window}: phase error {math.degrees(rms):.2f} deg rms, "
              f"BER {errors / total:.3e} ({errors} in {total} bits)")
        return 0

    variants = VARIANTS if args.variants else None
    start = None if args.phase is None else math.radians(args.phase)
    ebn0, results = judge(args.fmt, args.window, args.linewidth, args.symbols, args.seed, args.ebn0, variants, start)
    print(f"{args.fmt} Eb/N0 {ebn0:.2f} dB, W {args.window}, linewidth x T {args.linewidth:g}, "
          f"{args.symbols} symbols per polarization")
    # The BER penalty is read off the AWGN curve at the BER of the float search
    reference_snr, reference_ber = results[0][2], results[0][3]
    for name, rms, snr, ber in results:
        penalty = ebn0_for_ber(args.fmt, reference_ber) - ebn0_for_ber(args.fmt, ber)
        print(f"  {name:8s} phase error {rms:5.2f} deg rms  SNR {snr:6.2f} dB  loss {reference_snr - snr:5.2f} dB  "
              f"BER {ber:.3e}  penalty {penalty:5.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
