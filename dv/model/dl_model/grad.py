# =============================================================================
# grad.py : bit-true model of dl_grad and the equalizer loop
# =============================================================================

import argparse
import math
import sys
from collections import deque
from dataclasses import replace

import numpy as np

from .fixed import sat, seq_ge
from .interp import SHIFT_DROP, SHIFT_NONE, SHIFT_REPEAT
from .mimo import WindowBuilder, clamp_taps, shift_bank, tap_window
from .err import Err
from .mon import KICK_CPLX, KICK_NONE, KICK_REAL
from .params import LAT_FOE, SEQ_MOD

DL_DEPTH = 64
CENTROID_DELAY = 7
SING_DELAY = 8
SING_PERSIST = 4
SING_LEAD = 10


# =============================================================================
# dl_grad
# =============================================================================
POSITION_STEP = 40503


def position_offset(symbols, block):
    """o(b): the lane offset of the positions of error block b."""
    return ((block * POSITION_STEP) % 65536) >> (16 - (symbols.bit_length() - 1))


def positions(symbols, num_samp, block=0):
    """Lanes of the gradient of error block b, those of o(b) = 0 for block 0."""
    offset = position_offset(symbols, block % 65536)
    return [((k * symbols) // num_samp + offset) % symbols for k in range(num_samp)]


def norm_factor(num_samp):
    return int(math.floor(2048 / num_samp + 0.5))


# -----------------------------------------------------------------------------
# Singularity guard arithmetic
# -----------------------------------------------------------------------------
def sing_low(bank, num_taps, max_taps, thresh):
    """Zero-frequency determinant test of one bank, exact integers."""
    low, high = tap_window(clamp_taps(num_taps, max_taps), max_taps)
    sums = [[(int(bank[i, j, low:high + 1, 0].sum()), int(bank[i, j, low:high + 1, 1].sum()))
             for j in range(2)] for i in range(2)]

    def mul(a, b):
        return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])

    d0 = mul(sums[0][0], sums[1][1])
    d1 = mul(sums[0][1], sums[1][0])
    det = (d0[0] - d1[0], d0[1] - d1[1])
    power = sum(v[0] * v[0] + v[1] * v[1] for row in sums for v in row)
    return 256 * (abs(det[0]) + abs(det[1])) < thresh * power


def sing_reference(bank, num_taps, max_taps):
    """On-time tap of the largest X-row energy, the lowest on a tie."""
    centre = max_taps // 2
    low, high = tap_window(clamp_taps(num_taps, max_taps), max_taps)
    best = None
    best_m = None
    for m in range(low, high + 1):
        if (m - centre) % 2:
            continue
        energy = int((bank[0, :, m, :].astype(np.int64) ** 2).sum())
        if best is None or energy > best:
            best = energy
            best_m = m
    return best_m


def kick_rows(acc, kick):
    """Turn the X and Y accumulator rows by 3/4 [1, -1; 1, 1] or 3/4 [1, j; j, 1]."""
    x, y = acc[0], acc[1]
    out = np.empty_like(acc)
    if kick == KICK_REAL:
        out[0] = x - y
        out[1] = y + x
    elif kick == KICK_CPLX:
        out[0, ..., 0] = x[..., 0] - y[..., 1]
        out[0, ..., 1] = x[..., 1] + y[..., 0]
        out[1, ..., 0] = y[..., 0] - x[..., 1]
        out[1, ..., 1] = y[..., 1] + x[..., 0]
    else:
        return acc
    return sat(out - (out >> 2), 24)


def sing_mirror(bank, reference, num_taps, max_taps):
    """Y rows rebuilt from the X row: h_yy[m] = h_xx*[k], h_yx[m] = -h_xy*[k]."""
    low, high = tap_window(clamp_taps(num_taps, max_taps), max_taps)
    rows = np.zeros((2, max_taps, 2), dtype=np.int64)
    for m in range(low, high + 1):
        k = 2 * reference - m
        if k < low or k > high:
            continue
        rows[1, m, 0] = bank[0, 0, k, 0]
        rows[1, m, 1] = min(-int(bank[0, 0, k, 1]), 511)
        rows[0, m, 0] = min(-int(bank[0, 1, k, 0]), 511)
        rows[0, m, 1] = bank[0, 1, k, 1]
    return rows


class Grad:
    def __init__(self, build, upd_delay):
        self.build = build
        self.delay = upd_delay
        self.depth = DL_DEPTH
        self.acc = np.zeros((2, 2, build.max_taps, 2), dtype=np.int64)
        self.windows = WindowBuilder(build)
        self.line = {}
        self.updates = {}
        self.steps = 0
        self.coef = None
        self.snapshots = []
        self.load_done = False
        self.request = None
        self.hold_until = None
        self.discard_target = None
        self.persist = 0
        self.last_sign = 0
        self.shift_out = None
        self.evaluations = {}
        self.cent_shift = False
        self.err_cfg = {}
        self.hold_below = None
        self.last_over = False
        self.new_request = None
        self.default_cfg = None
        self.sing_banks = {}
        self.sing_count = 0
        self.sing_hold = None
        self.sing_due = None
        self.sing_target = None
        self.sing_reference = None
        self.sing_event = False
        self.sing_events = 0
        self.kicks = []

    # -------------------------------------------------------------------------
    # Gradient of one error block
    # -------------------------------------------------------------------------
    def gradient(self, window, e, cfg, block=0):
        build = self.build
        symbols = build.symbols
        max_taps = build.max_taps
        num_samp = min(max(cfg.num_samp, 4), symbols)
        num_taps = clamp_taps(cfg.num_taps, max_taps)
        low, high = tap_window(num_taps, max_taps)
        mu = min(max(cfg.mu_shift, 8), 16)

        lanes = np.array(positions(symbols, num_samp, block))
        taps = np.arange(low, high + 1)
        index = 2 * lanes[:, None] + max_taps - 1 - taps[None, :]
        x = window[:, index]
        err = e[:, lanes]
        er, ei = err[..., 0], err[..., 1]
        xr, xi = x[..., 0], x[..., 1]
        g_re = np.einsum("in,jnm->ijm", er, xr) + np.einsum("in,jnm->ijm", ei, xi)
        g_im = np.einsum("in,jnm->ijm", ei, xr) - np.einsum("in,jnm->ijm", er, xi)
        grad = np.zeros((2, 2, max_taps, 2), dtype=np.int64)
        grad[:, :, low:high + 1, 0] = g_re
        grad[:, :, low:high + 1, 1] = g_im

        g = (grad * norm_factor(num_samp) + (1 << 10)) >> 11
        if mu <= 14:
            delta = sat(g << (14 - mu), 24)
        else:
            delta = (g + (1 << (mu - 15))) >> (mu - 14)
        inside = np.zeros(max_taps, dtype=bool)
        inside[low:high + 1] = True
        return delta, inside, cfg

    def apply(self, update):
        delta, inside, cfg = update
        leak = (self.acc >> cfg.leak_shift) if cfg.leak_en else 0
        new = sat(self.acc - delta - leak, 24)
        new[:, :, ~inside] = 0
        self.acc = new

    def bank(self):
        return sat((self.acc + (1 << 13)) >> 14, 10)

    # -------------------------------------------------------------------------
    # One symbol step q
    # -------------------------------------------------------------------------
    def step(self, seq, data, sb, err_in, eq_init, tap, cfg_of_seq, eq_kick=KICK_NONE):
        """err_in: (n, valid, e) on err in this step, or None.

        cfg_of_seq maps a block number to the dl_grad settings of the
        update computed from that block. Returns the coefficient output
        presented in the next step as (tag, bank).
        """
        self.steps += 1
        q = seq

        # Delay line, written one step late with the completed window
        done = self.windows.push(data, sb, (seq - 1) % SEQ_MOD)
        if done is not None:
            window, sb_prev, stored = done
            self.line[sb_prev.seq % self.depth] = (sb_prev.seq, window)

        # Error block n arriving now lands in step n + D - 1
        if err_in is not None:
            n, valid, e = err_in
            stored = self.line.get(n % self.depth)
            cfg_n = cfg_of_seq(n)
            self.err_cfg[n % SEQ_MOD] = cfg_n
            self.err_cfg.pop((n - 4 * self.delay) % SEQ_MOD, None)
            if valid and stored is not None and stored[0] == n and self.steps >= self.depth:
                if not cfg_n.eq_freeze:
                    self.updates[(n + self.delay - 1) % SEQ_MOD] = (n, self.gradient(stored[1], e, cfg_n, n))

        # Next accumulator value, in the priority order of the schedule
        self.load_done = False
        self.sing_event = False
        landing = sb.shift != SHIFT_NONE and sb.shift_taps
        pending = self.updates.pop(q % SEQ_MOD, None)
        rebuild = self.sing_due is not None and self.sing_due == q % SEQ_MOD
        if rebuild:
            self.sing_due = None
        if tap.load_pending and sb.live and tap.load_target == (q + 1) % SEQ_MOD:
            self.acc = np.asarray(tap.load_taps, dtype=np.int64) << 14
            self.load_done = True
        elif eq_init:
            self.acc = np.zeros_like(self.acc)
            centre = self.build.max_taps // 2
            self.acc[0, 0, centre, 0] = 1 << 22
            self.acc[1, 1, centre, 0] = 1 << 22
        elif eq_kick != KICK_NONE:
            self.acc = kick_rows(self.acc, eq_kick)
            self.kicks.append((q, eq_kick))
        elif landing:
            self.acc = shift_bank(self.acc, sb.shift)
        elif rebuild and not self._cfg_of_block((q + 1 - self.delay) % SEQ_MOD).eq_freeze:
            self._rebuild(q)
        elif pending is not None and not self._discarded(pending[0]):
            if self._y_discarded(pending[0]):
                held = self.acc[1].copy()
                self.apply(pending[1])
                self.acc[1] = held
            else:
                self.apply(pending[1])

        # coef.load is 1 from step D + 1, counting the first step as 0, and
        # in the step after a tap load. The guards see only the banks from
        # step D + 1 on.
        filled = self.steps >= self.delay + 1
        self.coef = ((q + 1) % SEQ_MOD, self.bank()) if filled or self.load_done else None

        # Centroid decision for the bank tagged q - 7
        self.new_request = None
        if filled:
            self.evaluations[(q + 1) % SEQ_MOD] = self.coef[1]
        tag = (q - CENTROID_DELAY) % SEQ_MOD
        bank = self.evaluations.pop(tag, None)
        if bank is not None:
            self._centroid(q, tag, bank)

        # Singularity decision for the bank tagged q - 8
        if filled:
            self.sing_banks[(q + 1) % SEQ_MOD] = self.coef[1]
        tag = (q - SING_DELAY) % SEQ_MOD
        self._singularity(q, tag, self.sing_banks.pop(tag, None))
        return self.coef

    # -------------------------------------------------------------------------
    # Singularity guard
    # -------------------------------------------------------------------------
    def _cfg_of_block(self, n):
        cfg = self.err_cfg.get(n % SEQ_MOD)
        return self.default_cfg if cfg is None else cfg

    def _singularity(self, q, tag, bank):
        if self.sing_hold is not None:
            if seq_ge(tag, self.sing_hold):
                self.sing_hold = None
        held = self.sing_hold is not None
        cfg = self._cfg_of_block((tag - self.delay) % SEQ_MOD)
        if bank is None or cfg is None or not cfg.sing_en or held:
            self.sing_count = 0
            return
        if not sing_low(bank, cfg.num_taps, self.build.max_taps, cfg.sing_thresh):
            self.sing_count = 0
            return
        self.sing_count += 1
        if self.sing_count < SING_PERSIST:
            return
        self.sing_count = 0
        target = (tag + SING_LEAD) % SEQ_MOD
        self.sing_target = target
        self.sing_due = (target - 1) % SEQ_MOD
        self.sing_reference = sing_reference(bank, cfg.num_taps, self.build.max_taps)
        self.sing_hold = (target + self.delay) % SEQ_MOD

    def _rebuild(self, q):
        cfg = self._cfg_of_block((q + 1 - self.delay) % SEQ_MOD)
        rows = sing_mirror(self.bank(), self.sing_reference, cfg.num_taps, self.build.max_taps)
        self.acc[1] = rows << 14
        self.sing_event = True
        self.sing_events += 1

    def _y_discarded(self, n):
        if self.sing_target is None:
            return False
        target = self.sing_target
        if seq_ge(n, target):
            self.sing_target = None
            return False
        return seq_ge((n + self.delay) % SEQ_MOD, target)

    # -------------------------------------------------------------------------
    # Centroid control
    # -------------------------------------------------------------------------
    def _centroid(self, q, tag, bank):
        cfg = self.err_cfg.get((tag - self.delay) % SEQ_MOD)
        if cfg is None:
            cfg = self.default_cfg
        max_taps = self.build.max_taps
        centre = max_taps // 2
        num_taps = clamp_taps(cfg.num_taps, max_taps)
        low, high = tap_window(num_taps, max_taps)
        energy = bank[..., 0] ** 2 + bank[..., 1] ** 2
        d = 0
        for i in range(2):
            dom = 0 if energy[i, 0, low:high + 1].sum() >= energy[i, 1, low:high + 1].sum() else 1
            back = energy[i, dom, centre + 1:centre + num_taps // 2].sum()
            front = energy[i, dom, centre - num_taps // 2 + 1:centre].sum()
            d += int(back - front)
        over = abs(d) > 16 * cfg.centroid_thresh
        held = self.hold_below is not None and not seq_ge(tag, self.hold_below)
        if self.hold_below is not None and not held:
            self.hold_below = None
        if not cfg.centroid_en or held or not over:
            self.persist = 0
        elif self.persist != 0 and (d > 0) == (self.last_sign > 0):
            self.persist = min(self.persist + 1, 255)
            self.last_sign = d
        else:
            self.persist = 1
            self.last_sign = d
        if (self.persist >= max(1, cfg.centroid_persist) and self.request is None and not held
                and cfg.centroid_en):
            target = (q + self.build.lead_k) % SEQ_MOD
            direction = SHIFT_REPEAT if d > 0 else SHIFT_DROP
            self.request = (target, direction)
            self.new_request = self.request
            self.discard_target = target
            self.hold_below = (target + self.delay) % SEQ_MOD
            self.persist = 0

    def request_answered(self):
        self.request = None

    def _discarded(self, n):
        if self.discard_target is None:
            return False
        target = self.discard_target
        if seq_ge(n, target):
            self.discard_target = None
            return False
        return seq_ge(target, (n + 1) % SEQ_MOD) and seq_ge((n + self.delay) % SEQ_MOD, target)


# =============================================================================
# Equalizer loop entry point and command line
# =============================================================================
class _Direct:
    """Configuration stage that never changes."""

    def __init__(self, cfg):
        self.cfg = cfg

    def at(self, seq):
        return self.cfg


class _NoTap:
    load_pending = False
    load_target = 0
    load_taps = None


def run_eq_loop(steps, build, cfg, carrier_delay=None):
    """dl_mimo, dl_err and dl_grad closed with an ideal carrier path.

    steps: list of dicts with "block" (interp.Block), "eq_run", "eq_init" and
    optionally "eq_kick".
    The dl_mimo output reaches dl_err as r unchanged with theta = 0 after
    carrier_delay steps (LAT_FOE + LAT_CPR by default), so updates land
    exactly UPD_DELAY blocks later. Returns per step a dict with "y" (None
    while void, else (seq, y)), "err" ((seq, valid, e) or None) and "coef"
    ((tag, taps) presented in the next step).
    """
    from .mimo import Mimo

    delay = LAT_FOE + build.lat_cpr if carrier_delay is None else carrier_delay
    mimo = Mimo(build, cfg)
    grad = Grad(build, build.upd_delay)
    grad.default_cfg = cfg
    err = Err(build)
    stage = _Direct(cfg)
    carrier = deque([None] * delay)
    coef = None
    out = []
    for step in steps:
        block = step["block"]
        data = block.samples()
        y = mimo.step(block.seq, data, block, coef, cfg)
        carrier.append(y)
        delayed = carrier.popleft()
        cpr_like = None
        if delayed is not None:
            cpr_like = _CprLike(delayed[1], delayed[0], np.zeros(delayed[0].shape[:2], dtype=np.int64))
        e = err.step(cpr_like, step.get("eq_run", 1), cfg)
        coef = grad.step(block.seq, data, block, e, step.get("eq_init", 0), _NoTap(), stage.at,
                         step.get("eq_kick", KICK_NONE))
        out.append({"y": None if y is None else (y[1].seq, y[0]), "err": e, "coef": coef,
                    "request": grad.new_request})
    return out


class _CprLike:
    def __init__(self, sb, r, theta):
        self.sb = sb
        self.r = r
        self.theta = theta


def main(argv=None):
    from .config import Config
    from .interp import Symbol
    from .params import ERR_W, SMP_W, SYM_W, TAP_W, build as make_build
    from .unitio import pack_complex, parse_hex, unpack_complex, unpack_sb

    parser = argparse.ArgumentParser(description="dl_mimo, dl_err and dl_grad loop model")
    parser.add_argument("vectors_in")
    parser.add_argument("vectors_out")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    parser.add_argument("--set", action="append", default=[], metavar="FIELD=VALUE",
                        help="configuration field, e.g. num_taps=8")
    args = parser.parse_args(argv)
    sizes = make_build(args.build)
    cfg = replace(Config(), **{k: int(v, 0) for k, v in (s.split("=") for s in args.set)})

    steps = []
    with open(args.vectors_in) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0] != "S":
                continue
            block = unpack_sb(parse_hex(tokens[1]))
            samples = unpack_complex(parse_hex(tokens[2]), (2, sizes.lanes), SMP_W)
            block.symbols = []
            for j in range(sizes.symbols):
                block.symbols.append(Symbol(samples[:, 2 * j:2 * j + 2], 0))
            kick = int(tokens[5]) if len(tokens) > 5 else KICK_NONE
            steps.append({"block": block, "eq_run": int(tokens[3]), "eq_init": int(tokens[4]), "eq_kick": kick})

    with open(args.vectors_out, "w") as handle:
        for index, result in enumerate(run_eq_loop(steps, sizes, cfg)):
            y = result["y"]
            e = result["err"]
            tag, taps = result["coef"]
            y_text = "- -" if y is None else f"{y[0]:x} {pack_complex(y[1], SYM_W):x}"
            e_text = "- - -" if e is None else f"{e[0]:x} {int(e[1])} {pack_complex(e[2], ERR_W):x}"
            handle.write(f"O {index} {y_text} {e_text} {tag:x} {pack_complex(taps, TAP_W):x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
