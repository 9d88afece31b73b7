#!/usr/bin/env python3
# =============================================================================
# foe_header_study.py : header products of the coarse estimate, per term
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import float_model as fm  # noqa: E402
from dl_model import foe, top  # noqa: E402
from dl_model.params import build  # noqa: E402
from dl_model.vectors import read_input  # noqa: E402

# Registers
CTRL       = 0x008
TED_SPS    = 0x054
TED_LOOP   = 0x058
EQ_CTRL    = 0x05C
ERR_CTRL   = 0x064
SING       = 0x06C
FOE_LOOP   = 0x070
FRAME      = 0x078
PILOT_SEL  = 0x07C
ACQ_TIME   = 0x0A0
PILOT_BANK = 0x880

# Start-up settings of the QAM formats
ACQ_TIMES = [(64, 1024), (256, 2048), (1024, 2048), (256, 2048), (0, 4096), (64, 2048), (192, 0)]

UNITS = 65536.0


# =============================================================================
# Stimulus at any rate
# =============================================================================
def rrc(t, rolloff):
    """Root-raised-cosine pulse at times t in symbols, unit peak energy."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * rolloff * t) - 1) < 1e-7
    rest = ~(zero | edge)
    out[zero] = 1 - rolloff + 4 * rolloff / math.pi
    out[edge] = rolloff / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * rolloff))
                                          + (1 - 2 / math.pi) * math.cos(math.pi / (4 * rolloff)))
    tr = t[rest]
    num = np.sin(math.pi * tr * (1 - rolloff)) + 4 * rolloff * tr * np.cos(math.pi * tr * (1 + rolloff))
    den = math.pi * tr * (1 - (4 * rolloff * tr) ** 2)
    out[rest] = num / den
    return out


def shaped(symbols, times, rolloff, span=16):
    """Pulse-shaped waveform of one polarization at the given times."""
    base = np.floor(times).astype(np.int64)
    wave = np.zeros(times.shape, dtype=complex)
    for m in range(-span, span + 1):
        index = base + m
        valid = (index >= 0) & (index < symbols.shape[0])
        wave[valid] += symbols[index[valid]] * rrc(times[valid] - index[valid], rolloff)
    return wave


def link_samples(args, symbols, rng):
    count = int((symbols.shape[1] - 40) * args.sps)
    times = np.arange(count) / args.sps + 20.0

    # DGD on principal axes at dgd_angle, then an elliptical rotation
    half = 0.5 * args.dgd
    early = [shaped(symbols[p], times + half, args.rolloff) for p in range(2)]
    late = [shaped(symbols[p], times - half, args.rolloff) for p in range(2)]
    c, s = math.cos(args.dgd_angle), math.sin(args.dgd_angle)
    fast = c * early[0] + s * early[1]
    slow = -s * late[0] + c * late[1]
    x = c * fast - s * slow
    y = s * fast + c * slow
    theta, phi = args.sop, args.sop_phase
    rot = np.array([[math.cos(theta) * np.exp(1j * phi), -math.sin(theta)],
                    [math.sin(theta), math.cos(theta) * np.exp(-1j * phi)]])
    wave = rot @ np.stack([x, y])

    # Carrier offset and laser phase noise, per symbol time
    phase = 2 * math.pi * args.fo * times
    if args.linewidth:
        steps = rng.normal(0, math.sqrt(2 * math.pi * args.linewidth / args.sps), count)
        phase = phase + np.cumsum(steps)
    wave = wave * np.exp(1j * phase)

    # Noise for Es/N0 per polarization
    power = np.mean(np.abs(wave) ** 2)
    sigma = math.sqrt(power * args.sps / 10 ** (args.esn0 / 10) / 2)
    wave = wave + sigma * (rng.normal(size=wave.shape) + 1j * rng.normal(size=wave.shape))

    scale = args.rms_lsb / math.sqrt(np.mean(np.abs(wave) ** 2))
    quant = lambda v: np.clip(np.round(v * scale), -128, 127)
    return quant(wave.real) + 1j * quant(wave.imag)


def write_link(args, run_dir):
    rng = np.random.default_rng(args.seed)
    frame = fm.FrameFormat(args.period, args.groups)
    lanes = 2 * build(args.build).symbols
    frames = int(args.symbols / frame.length) + 2
    codes = fm.pilot_codes(rng, frame)
    symbols, _ = fm.framed_symbols(frames, args.fmt, frame, codes, rng)
    symbols[1] = np.roll(symbols[1], args.pol_delay)
    samples = link_samples(args, symbols, rng)

    hdr_avg = 0
    while hdr_avg < 4 and (2 << hdr_avg) * frame.length <= 512 * build(args.build).symbols:
        hdr_avg += 1
    if args.hdr_avg is not None:
        hdr_avg = args.hdr_avg
    radius = fm.Constellation(args.fmt).radius_register(frame)
    writes = [
        (TED_SPS, int(args.sps_reg * 16384 + 0.5)),
        (ERR_CTRL, radius << 16),
        (EQ_CTRL, (args.mu << 24) | (args.nsamp << 16) | (args.taps << 8) | fm.FORMAT_CODES[args.fmt]),
        (FRAME, (108 << 24) | (4 << 16) | (args.groups << 8) | args.period),
    ]
    writes += [(PILOT_BANK + 4 * w, word) for w, word in enumerate(fm.pilot_words(codes))]
    writes += [(ACQ_TIME + 4 * s, (t << 16) | d) for s, (d, t) in enumerate(ACQ_TIMES)]
    writes += [(TED_LOOP, (14 << 8) | 8),
               (FOE_LOOP, (hdr_avg << 20) | (args.foe_ki << 8) | args.foe_kp)]
    if args.sing:
        writes.append((SING, (args.sing << 8) | 1))
    writes += [(PILOT_SEL, 1), (CTRL, 2), (CTRL, 0)]

    lines = ["G", "G"]
    for addr, data in writes:
        if data is None:
            continue
        lines.append(f"W {addr:03x} {data:08x} f")
        lines += ["G", "G"]
    lines += ["G"] * 4
    ready = 1
    count = samples.shape[1] // lanes
    for block in range(count):
        while rng.random() >= args.valid:
            lines.append("G")
        chunk = samples[:, block * lanes:(block + 1) * lanes]
        word = 0
        for lane in range(lanes):
            fields = (chunk[0, lane].real, chunk[0, lane].imag, chunk[1, lane].real, chunk[1, lane].imag)
            for k, value in enumerate(fields):
                word |= (int(value) & 0xFF) << (32 * lane + 8 * k)
        lines.append(f"I {word:0{lanes * 8}x}")
        now = int(rng.random() < args.ready)
        if now != ready:
            lines.append(f"T {now}")
            ready = now
    lines += ["G"] * 400
    os.makedirs(run_dir, exist_ok=True)
    with open(os.path.join(run_dir, "input.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


# =============================================================================
# Instrumented header collection
# =============================================================================
class HeaderLog:
    """Every product of Foe.collect, tagged with the state of the receiver."""

    def __init__(self, model):
        self.model = model
        self.products = []
        self.completions = []
        self.loads = []
        self.headers = [0, 0]

    def __enter__(self):
        log = self
        original_collect = foe.Foe.collect
        original_load = foe.Foe.load

        def collect(self, out, headers=1):
            s = self.symbols
            prev_r, prev_known = self.da_prev if self.da_prev is not None else (
                np.zeros((2, 2), dtype=np.int64), np.zeros(2, dtype=np.int64))
            r = np.concatenate([prev_r[:, None], out.data], axis=1)
            known = np.concatenate([prev_known[:, None], out.ksb_known], axis=1)
            state = list(self.collecting)
            dp = log.model.dp
            for o in range(2):
                for lane in range(s):
                    if out.ksb_mark[o, lane] != foe.MARK_HEADER:
                        continue
                    j = int(out.position[o, lane])
                    if state[o] == "idle" and j == 0:
                        state[o] = "collect"
                    elif state[o] == "collect" and j >= 1:
                        cur, old = r[o, lane + 1], r[o, lane]
                        log.products.append(dict(
                            block=self.block, seq=out.sb.seq, live=out.live, o=o, lane=lane, j=j,
                            cur=complex(*cur), old=complex(*old),
                            known=int(known[o, lane + 1]), known_old=int(known[o, lane]),
                            acq=dp.mon.state, header=log.headers[o]))
                        if j == foe.HDR_LEN - 1:
                            state[o] = "done"
                            log.headers[o] += 1
            angle = original_collect(self, out, headers)
            if angle is not None:
                log.completions.append(dict(block=self.block, angle=int(foe.signed16(angle)),
                                            products=len(log.products)))
            return angle

        def load(self, c):
            log.loads.append(dict(block=self.block, value=int(foe.signed16(c))))
            return original_load(self, c)

        self.saved = (original_collect, original_load)
        foe.Foe.collect = collect
        foe.Foe.load = load
        return self

    def __exit__(self, *exc):
        foe.Foe.collect, foe.Foe.load = self.saved


def turns(z):
    return np.angle(z) / (2 * math.pi) * UNITS


def known_point(code):
    return complex(1 - 2 * (code & 1), 1 - 2 * (code >> 1 & 1))


def isi_fit(products, o, omega, reach=2):
    """Least-squares fit of the header symbols on their known neighbours, and
    the estimate error that the fitted intersymbol interference alone gives."""
    heads = {}
    codes = {}
    for p in products:
        if p["o"] != o:
            continue
        heads.setdefault(p["header"], {})[p["j"]] = p["cur"] * np.exp(-1j * omega * p["j"])
        codes[p["j"]] = p["known"]
        codes[p["j"] - 1] = p["known_old"]
    h = np.array([known_point(codes[j]) for j in range(64)])
    rows, rhs = [], []
    for items in heads.values():
        if len(items) != 63:
            continue
        v = np.array([items[j] for j in range(1, 64)])
        v = v * np.conj(np.sum(v * np.conj(h[1:]))) / abs(np.sum(v * np.conj(h[1:])))
        for j in range(1 + reach, 64 - reach):
            rows.append([h[j + k] for k in range(-reach, reach + 1)])
            rhs.append(v[j - 1])
    coef, *_ = np.linalg.lstsq(np.array(rows), np.array(rhs), rcond=None)
    main = coef[reach]
    fitted = np.array([sum(coef[k + reach] * h[j + k] for k in range(-reach, reach + 1)
                           if 0 <= j + k < 64) for j in range(64)])
    z = fitted[1:] * np.conj(fitted[:-1]) * np.conj(h[1:]) * h[:-1]
    residual = np.array(rhs) - np.array(rows) @ coef
    print(f"output {o}: neighbours -{reach}..{reach} relative to the symbol: "
          + " ".join(f"{abs(c / main):.3f}@{turns(c / main):.0f}" for c in coef)
          + f", residual {np.sqrt(np.mean(np.abs(residual) ** 2)) / abs(main):.3f}, "
          f"estimate error of the fitted ISI alone {turns(np.sum(z)):+.1f}")


def product_of(p):
    return p["cur"] * np.conj(p["old"]) * np.conj(known_point(p["known"])) * known_point(p["known_old"])


def report(log, expected, sizes):
    products = log.products
    if not products:
        print("no header product collected")
        return
    start = 0
    for index, done in enumerate(log.completions):
        group = products[start:done["products"]]
        start = done["products"]
        plain = sum(product_of(p) for p in group)
        window = sum(p["j"] * (foe.HDR_LEN - p["j"]) * product_of(p) for p in group)
        print(f"completion {index}: sum of products {turns(plain) - expected:+.1f}, "
              f"with the weight j*(64-j) {turns(window) - expected:+.1f}")
        print(f"completion {index}: block {done['block']} estimate {done['angle']} "
              f"({done['angle'] - expected:+.1f}), {len(group)} products, "
              f"acquisition states {sorted(set(p['acq'] for p in group))}")
        for h in sorted(set((p["o"], p["header"]) for p in group)):
            items = [p for p in group if (p["o"], p["header"]) == h]
            terms = {}
            for p in items:
                key = (p["o"], "edge" if p["lane"] == 0 else "inner")
                terms.setdefault(key, []).append(product_of(p))
            text = ", ".join(f"out {o} {kind} {len(v)}: {turns(sum(v)) - expected:+.1f} "
                             f"|{abs(sum(v)) / len(v):.0f}|"
                             for (o, kind), v in sorted(terms.items()))
            total = sum(sum(v) for v in terms.values())
            common = sum(p["cur"] * np.conj(known_point(p["known"])) for p in items)
            print(f"  output {h[0]} header {h[1]} blocks {items[0]['block']}-{items[-1]['block']} "
                  f"states {sorted(set(p['acq'] for p in items))} phase {turns(common):.0f}: {turns(total) - expected:+.1f}, {text}")
    # Phase of each header symbol against its known point, less the mean of
    # its block and output, averaged per lane
    lanes = {}
    blocks = {}
    for p in products:
        blocks.setdefault((p["block"], p["o"]), []).append((p["lane"], p["cur"] * np.conj(known_point(p["known"]))))
    for (block, o), items in blocks.items():
        mean = sum(z for _, z in items)
        for lane, z in items:
            lanes.setdefault((o, lane), []).append(z * np.conj(mean) / abs(mean))
    for o in range(2):
        row = [turns(sum(lanes[(o, lane)])) if (o, lane) in lanes else float("nan")
               for lane in range(sizes.symbols)]
        print(f"output {o} phase per lane against the block mean: " + " ".join(f"{v:.0f}" for v in row))

    # Deterministic part of each header symbol over the headers of the
    # completion: r conj(h) less the offset ramp and the header's own phase
    omega = 2 * math.pi * expected / UNITS
    for o in range(2):
        heads = {}
        for p in products:
            if p["o"] != o:
                continue
            heads.setdefault(p["header"], {})[p["j"]] = p["cur"] * np.conj(known_point(p["known"])) * np.exp(-1j * omega * p["j"])
        rows = []
        for h, items in heads.items():
            if len(items) != 63:
                continue
            v = np.array([items[j] for j in range(1, 64)])
            rows.append(v * np.conj(v.sum()) / abs(v.sum()))
        d = np.mean(rows, axis=0)
        spread = turns(d)
        bias = turns(np.sum(d[1:] * np.conj(d[:-1])))
        isi_fit(products, o, omega)
        print(f"output {o}: {len(rows)} headers, phase of header symbols 1..63 (units): "
              + " ".join(f"{v:.0f}" for v in spread))
        print(f"output {o}: estimate error of the mean header {bias:+.1f} "
              f"(first {spread[0]:.0f}, last {spread[-1]:.0f}, (last - first)/62 {(spread[-1] - spread[0]) / 62:+.1f}), "
              f"magnitude min {np.abs(d).min():.0f} max {np.abs(d).max():.0f}")
    for load in log.loads:
        print(f"load at step {load['block']}: {load['value']} ({load['value'] - expected:+.1f})")


def main():
    parser = argparse.ArgumentParser(description="header products of the coarse frequency estimate")
    parser.add_argument("run_dir")
    parser.add_argument("--write", action="store_true", help="write input.txt first")
    parser.add_argument("--build", default="full", choices=("full", "reduced"))
    parser.add_argument("--fmt", default="64qam")
    parser.add_argument("--esn0", type=float, default=31.0)
    parser.add_argument("--sps", type=float, default=2.25002)
    parser.add_argument("--sps-reg", type=float, default=2.25)
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--fo", type=float, default=0.0283, help="offset in cycles per symbol")
    parser.add_argument("--linewidth", type=float, default=1.6e-6, help="linewidth times symbol period")
    parser.add_argument("--sop", type=float, default=0.5)
    parser.add_argument("--sop-phase", type=float, default=0.7)
    parser.add_argument("--dgd", type=float, default=0.3)
    parser.add_argument("--dgd-angle", type=float, default=0.4)
    parser.add_argument("--pol-delay", type=int, default=6)
    parser.add_argument("--valid", type=float, default=0.97)
    parser.add_argument("--ready", type=float, default=0.87)
    parser.add_argument("--period", type=int, default=16)
    parser.add_argument("--groups", type=int, default=12)
    parser.add_argument("--sing", type=int, default=16)
    parser.add_argument("--foe-kp", type=int, default=12)
    parser.add_argument("--foe-ki", type=int, default=18)
    parser.add_argument("--hdr-avg", type=int)
    parser.add_argument("--mu", type=int, default=11)
    parser.add_argument("--taps", type=int, default=8)
    parser.add_argument("--nsamp", type=int)
    parser.add_argument("--rms-lsb", type=float, default=32.0)
    parser.add_argument("--symbols", type=int, default=1 << 18)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--loads", type=int, default=1, help="stop after this many loads")
    args = parser.parse_args()
    sizes = build(args.build)
    if args.nsamp is None:
        args.nsamp = sizes.symbols
    if args.write:
        write_link(args, args.run_dir)

    cycles, _ = read_input(os.path.join(args.run_dir, "input.txt"))
    model = top.Top(sizes)
    with HeaderLog(model) as log:
        for cycle in cycles:
            model.step_cycle(cycle)
            if len(log.loads) >= args.loads:
                break
    report(log, args.fo * UNITS, sizes)
    return 0


if __name__ == "__main__":
    sys.exit(main())
