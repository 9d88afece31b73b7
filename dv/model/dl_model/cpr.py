# =============================================================================
# cpr.py : bit-true model of dl_cpr, both estimators and unwrap
# =============================================================================

import argparse
import sys
from collections import deque
from dataclasses import dataclass, replace

import numpy as np

from .fixed import sat
from .foe import complex_square, derotate, rnd, signed16, vector_angle
from .foe import MARK_HEADER, MARK_PILOT
from .qam import (FMT_16QAM, FMT_64QAM, KNOWN_QUARTER_LEVEL, by_lane_format, decision_code, grid_format,
                  is_qam, known_point, quarter_level)

LOOKAHEAD_SYMBOLS = 32
TEST_PHASES       = 32
TEST_STEP         = 512
DIST_LIMIT        = 31

BPS_COS = np.floor(128 * np.cos(2 * np.pi * np.arange(17) / 128) + 0.5).astype(np.int64)
BPS_SIN = np.floor(128 * np.sin(2 * np.pi * np.arange(17) / 128) + 0.5).astype(np.int64)


def half_window(window):
    return min(max(window >> 1, 4), 32)


def uses_search(cfg):
    return is_qam(cfg.fmt) or bool(cfg.cpr_bps)


# =============================================================================
# Blind phase search
# =============================================================================
def rail_distance(u, fmt, known=None):
    """Distance to the decided quarter-scale level, clipped. A known symbol
    is decided on the QPSK grid."""
    level = quarter_level(u, fmt)
    if known is not None:
        level = np.where(known, known_point(u, KNOWN_QUARTER_LEVEL), level)
    return np.minimum(np.abs(u - level), DIST_LIMIT)


def search_distances(x, fmt, mark=None):
    """x: [pol][sym][rail], mark: ksb marks [pol][sym]. Returns D_b as [pol][sym][b]."""
    z = sat(rnd(x, 2), 8)
    b = np.arange(TEST_PHASES)
    k = np.abs(b - 16)
    sign = np.where(b >= 16, 1, -1)
    c = BPS_COS[k]
    s = sign * BPS_SIN[k]
    re, im = z[..., 0, None], z[..., 1, None]
    y_re = rnd(re * c + im * s, 7)
    y_im = rnd(im * c - re * s, 7)
    known = None
    if mark is not None:
        mark = np.asarray(mark)
        known = ((mark == MARK_HEADER) | (mark == MARK_PILOT))[..., None]
    return rail_distance(y_re, fmt, known) ** 2 + rail_distance(y_im, fmt, known) ** 2


def search_estimate(window):
    """window: [pol][sym][b] sums. The smallest b wins a tie."""
    return (np.argmin(window, axis=-1) - 16) * TEST_STEP


@dataclass
class CprOut:
    sb: object
    r: np.ndarray
    dec: np.ndarray
    theta: np.ndarray
    jump: np.ndarray
    ksb_mark: np.ndarray
    ksb_known: np.ndarray
    live: bool


class Cpr:
    """Step b takes the dl_foe output presented in step b (blocks from 1)."""

    def __init__(self, build):
        self.build = build
        self.symbols = build.symbols
        self.lookahead = build.cpr_lookahead
        self.block = 0
        self.v_stream = np.zeros((2, 0, 2), dtype=np.int64)
        self.d_stream = np.zeros((2, 0, TEST_PHASES), dtype=np.int64)
        self.segment = np.zeros((2, 0), dtype=np.int64)
        self.d_pending = []
        self.v_start = 0
        self.queue = deque()
        self.e_prev = np.zeros(2, dtype=np.int64)
        self.k_prev = np.zeros(2, dtype=np.int64)
        self.segment_count = np.zeros(2, dtype=np.int64)
        self.kind_prev = [None, None]
        self.started = False
        self.outputs = deque([None] * (build.lat_cpr - self.lookahead))

    def step(self, foe_out, cfg, lane_fmt=None):
        """lane_fmt gives the format of each output and lane, cfg.fmt by default."""
        self.block += 1
        b = self.block
        symbols = self.symbols
        live = foe_out is not None and foe_out.live and foe_out.sb is not None and foe_out.sb.live
        if lane_fmt is None:
            lane_fmt = np.full((2, symbols), cfg.fmt, dtype=np.int64)
        search = (lane_fmt == FMT_16QAM) | (lane_fmt == FMT_64QAM) | bool(cfg.cpr_bps)

        x = foe_out.data if live else np.zeros((2, symbols, 2), dtype=np.int64)
        s = rnd(complex_square(x), 5)
        v = rnd(complex_square(s), 10)
        self.v_stream = np.concatenate([self.v_stream, v], axis=1)
        self.segment = np.concatenate([self.segment, self._segments(live, lane_fmt, search)], axis=1)

        # Search distances are formed when a window first needs them. Void
        # symbols add nothing to the search windows either.
        self.d_stream = np.concatenate([self.d_stream, np.zeros((2, symbols, TEST_PHASES), dtype=np.int64)],
                                       axis=1)
        if live:
            self.d_pending.append(((b - 1) * symbols, x, lane_fmt, foe_out.ksb_mark))
        self.queue.append((b, x, foe_out, half_window(cfg.cpr_window), live, lane_fmt, search))

        # Blocks whose window lookahead is now available
        result = None
        if len(self.queue) > self.lookahead:
            result = self._finish(*self.queue.popleft())
        self.outputs.append(result)
        return self.outputs.popleft()

    def _segments(self, live, lane_fmt, search):
        """Segment number of each symbol of a block, per output. A live symbol
        whose estimator or grid differs from the live symbol before it starts
        a segment, except the first live symbol after reset."""
        numbers = np.repeat(self.segment_count[:, None], self.symbols, axis=1)
        if not live:
            return numbers
        for out in range(2):
            for lane in range(self.symbols):
                kind = (bool(search[out, lane]), grid_format(int(lane_fmt[out, lane])))
                if self.kind_prev[out] is not None and kind != self.kind_prev[out]:
                    self.segment_count[out] += 1
                self.kind_prev[out] = kind
                numbers[out, lane] = self.segment_count[out]
        return numbers

    def _finish(self, b, x, foe_out, h, live, fmt, search):
        symbols = self.symbols
        first = (b - 1) * symbols
        local = first - self.v_start
        n = local + LOOKAHEAD_SYMBOLS + np.arange(symbols)
        # Estimator of each output and lane
        e = np.zeros((2, symbols), dtype=np.int64)
        if search.any():
            for start, symbols_in, fmt_in, mark_in in self.d_pending:
                offset = start - self.v_start
                self.d_stream[:, offset:offset + symbols] = by_lane_format(
                    fmt_in, lambda f, symbols_in=symbols_in, mark_in=mark_in: search_distances(symbols_in, f,
                                                                                                mark_in))
            self.d_pending = []
            window = self._window(self.d_stream, self.segment, n, h)
            e = np.where(search, search_estimate(window), e)
        if not search.all():
            window = self._window(self.v_stream, self.segment, n, h)
            angle = vector_angle(window[..., 0], window[..., 1])
            e = np.where(search, e, signed16(angle + 32768) >> 2)

        # Trim the streams to what later windows can still reach
        keep_from = local + symbols - LOOKAHEAD_SYMBOLS
        if keep_from > 0:
            self.v_stream = self.v_stream[:, keep_from:]
            self.d_stream = self.d_stream[:, keep_from:]
            self.segment = self.segment[:, keep_from:]
            self.v_start += keep_from
            self.d_pending = [entry for entry in self.d_pending if entry[0] >= self.v_start]

        if not live:
            return None if foe_out is None else CprOut(
                foe_out.sb, np.zeros_like(x), np.zeros((2, symbols), dtype=np.int64),
                np.zeros((2, symbols), dtype=np.int64), np.zeros((2, symbols), dtype=bool),
                foe_out.ksb_mark, foe_out.ksb_known, False)

        # Quadrant unwrap, lane by lane in Python integers to avoid the
        # per-lane array overhead
        steps = np.zeros((2, symbols), dtype=np.int64)
        k = np.zeros((2, symbols), dtype=np.int64)
        estimates = e.tolist()
        for out in range(2):
            e_prev = int(self.e_prev[out])
            k_prev = int(self.k_prev[out])
            for lane, estimate in enumerate(estimates[out]):
                g = estimate - e_prev
                step = -1 if g >= 8192 else (1 if g < -8192 else 0)
                k_prev = (k_prev + step) % 4
                steps[out, lane] = step
                k[out, lane] = k_prev
                e_prev = estimate
            self.e_prev[out] = e_prev
            self.k_prev[out] = k_prev

        p = (e + 16384 * k) % 65536
        r = derotate(x, p)
        dec = by_lane_format(fmt, lambda f: decision_code(r, f))
        theta = (foe_out.phase[None, :] + p) % 65536
        return CprOut(foe_out.sb, r, dec, theta, steps != 0, foe_out.ksb_mark, foe_out.ksb_known, True)

    @staticmethod
    def _window(stream, segment, n, h):
        """Sums over n-h .. n+h-1 of the symbols in the segment of n."""
        pad = LOOKAHEAD_SYMBOLS
        padded = np.concatenate([np.zeros((2, pad) + stream.shape[2:], dtype=np.int64), stream], axis=1)
        numbers = np.concatenate([np.repeat(segment[:, :1], pad, axis=1), segment], axis=1)
        csum = np.concatenate([np.zeros((2, 1) + stream.shape[2:], dtype=np.int64), np.cumsum(padded, axis=1)],
                              axis=1)
        sums = np.empty((2, len(n)) + stream.shape[2:], dtype=np.int64)
        for out in range(2):
            own = numbers[out, n]
            low = np.maximum(n - h, np.searchsorted(numbers[out], own, side="left"))
            high = np.minimum(n + h, np.searchsorted(numbers[out], own, side="right"))
            sums[out] = csum[out, high] - csum[out, low]
        return sums


# =============================================================================
# Unit entry point and command line
# =============================================================================
def run_unit(steps, build, cfg):
    """steps: list of dl_foe outputs (foe.FoeOut), one per step.

    The first LAT_MIMO + LAT_FOE steps after reset are void whatever they
    carry. Returns the CprOut (or None) presented in each step.
    """
    cpr = Cpr(build)
    return [cpr.step(step, cfg) for step in steps]


def main(argv=None):
    from .config import Config
    from .foe import FoeOut
    from .params import SYM_W, build as make_build
    from .unitio import (pack_complex, pack_dec, pack_fields, pack_ksb, pack_phase, parse_hex,
                         unpack_complex, unpack_fields, unpack_ksb, unpack_sb)

    parser = argparse.ArgumentParser(description="dl_cpr unit model")
    parser.add_argument("vectors_in")
    parser.add_argument("vectors_out")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    parser.add_argument("--window", type=int, default=32, help="cpr_window")
    parser.add_argument("--fmt", type=int, default=0, choices=range(4), help="fmt code")
    parser.add_argument("--bps", type=int, default=0, choices=(0, 1), help="cpr_bps")
    args = parser.parse_args(argv)
    sizes = make_build(args.build)
    cfg = replace(Config(), cpr_window=args.window, fmt=args.fmt, cpr_bps=args.bps)
    s = sizes.symbols

    steps = []
    with open(args.vectors_in) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0] != "S":
                continue
            sb = unpack_sb(parse_hex(tokens[1]))
            data = unpack_complex(parse_hex(tokens[2]), (2, s), SYM_W)
            mark, known = unpack_ksb(parse_hex(tokens[3]), s)
            phase = unpack_fields(parse_hex(tokens[4]), (s,), 16)
            steps.append(FoeOut(sb.seq, sb, data, mark, known, phase, True))

    with open(args.vectors_out, "w") as handle:
        for index, out in enumerate(run_unit(steps, sizes, cfg)):
            if out is None or not out.live:
                handle.write(f"O {index} -\n")
                continue
            handle.write(f"O {index} {out.sb.seq:x} {pack_complex(out.r, SYM_W):x} {pack_dec(out.dec):x} "
                         f"{pack_phase(out.theta):x} {pack_fields(out.jump.astype(int), 1):x} "
                         f"{pack_ksb(out.ksb_mark, out.ksb_known):x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
