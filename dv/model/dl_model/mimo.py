# =============================================================================
# mimo.py : bit-true model of dl_mimo, window and butterfly
# =============================================================================

from collections import deque

import numpy as np

from .fixed import sat
from .interp import SHIFT_DROP, SHIFT_NONE, SHIFT_REPEAT


def clamp_taps(num_taps, max_taps):
    return (min(max(num_taps, 8), max_taps) // 4) * 4


def tap_window(num_taps, max_taps):
    centre = max_taps // 2
    return centre - num_taps // 2, centre + num_taps // 2 - 1


def shift_bank(bank, direction):
    """Move every filter by two T/2 positions, zero-filled."""
    out = np.zeros_like(bank)
    if direction == SHIFT_DROP:
        out[:, :, 2:] = bank[:, :, :-2]
    elif direction == SHIFT_REPEAT:
        out[:, :, :-2] = bank[:, :, 2:]
    else:
        out = bank.copy()
    return out


class WindowBuilder:
    """True-stream window of each block: history, data and lookahead."""

    def __init__(self, build):
        self.lanes = build.lanes
        self.hist = build.max_taps // 2 - 1
        self.look = self.hist
        self.tail = np.zeros((2, self.hist + 2, 2), dtype=np.int64)
        self.pending = None

    def history(self, data, sb):
        tail = self.tail
        if sb.shift == SHIFT_DROP:
            dropped = np.asarray(sb.dropped, dtype=np.int64)
            h = np.concatenate([tail[:, 4:self.hist + 2], dropped], axis=1)
        elif sb.shift == SHIFT_REPEAT:
            h = tail[:, :self.hist]
        else:
            h = tail[:, 2:]
        z = np.concatenate([h, data], axis=1)
        self.tail = z[:, -(self.hist + 2):].copy()
        return h

    def lookahead(self, data, sb):
        if sb.shift == SHIFT_DROP:
            dropped = np.asarray(sb.dropped, dtype=np.int64)
            return np.concatenate([dropped, data], axis=1)[:, :self.look]
        if sb.shift == SHIFT_REPEAT:
            return data[:, 2:2 + self.look]
        return data[:, :self.look]

    def push(self, data, sb, extra=None):
        """Take block b+1. Returns (window of block b, its sb, extra) or None."""
        h = self.history(data, sb)
        done = None
        if self.pending is not None:
            h_prev, d_prev, sb_prev, extra_prev = self.pending
            window = np.concatenate([h_prev, d_prev, self.lookahead(data, sb)], axis=1)
            done = (window, sb_prev, extra_prev)
        self.pending = (h, data, sb, extra)
        return done


def filter_block(window, bank, num_taps, build):
    """Decimated 2x2 butterfly of one block: [out pol][symbol][rail]."""
    symbols = build.symbols
    max_taps = build.max_taps
    low, high = tap_window(num_taps, max_taps)
    taps = np.arange(low, high + 1)
    index = 2 * np.arange(symbols)[:, None] + max_taps - 1 - taps[None, :]
    x = window[:, index]
    h = bank[:, :, low:high + 1]
    xr, xi = x[..., 0], x[..., 1]
    hr, hi = h[..., 0], h[..., 1]
    acc_re = np.einsum("ijm,jnm->in", hr, xr) - np.einsum("ijm,jnm->in", hi, xi)
    acc_im = np.einsum("ijm,jnm->in", hr, xi) + np.einsum("ijm,jnm->in", hi, xr)
    acc = np.empty(acc_re.shape + (2,), dtype=np.int64)
    acc[..., 0] = acc_re
    acc[..., 1] = acc_im
    return sat((acc + 128) >> 8, 10)


class Mimo:
    """Step q takes block q and the coefficient bank presented in step q."""

    def __init__(self, build, cfg):
        self.build = build
        self.cfg = cfg
        self.bank = np.zeros((2, 2, build.max_taps, 2), dtype=np.int64)
        self.windows = WindowBuilder(build)
        self.outputs = deque([None] * (build.lat_mimo - 1))

    def step(self, seq, data, sb, coef, cfg):
        """Returns the output presented in this step, or None while void."""
        if coef is not None and coef[0] == seq:
            self.bank = coef[1].copy()
        if sb.shift != SHIFT_NONE and sb.shift_taps:
            self.bank = shift_bank(self.bank, sb.shift)
        num_taps = clamp_taps(cfg.num_taps, self.build.max_taps)
        done = self.windows.push(data, sb, (self.bank.copy(), num_taps))

        result = None
        if done is not None:
            window, sb_prev, (bank, taps) = done
            result = (filter_block(window, bank, taps, self.build), sb_prev)
        self.outputs.append(result)
        return self.outputs.popleft()

    @property
    def active(self):
        return self.bank
