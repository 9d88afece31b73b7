# =============================================================================
# err.py : bit-true model of dl_err, CMA, RDE and DD-LMS errors
# =============================================================================

import math
from collections import deque

import numpy as np

from .fixed import sat
from .params import LAT_ERR
from .foe import MARK_HEADER, MARK_PILOT
from .qam import KNOWN_RING, by_lane_format, decision_value, is_qam, known_point, ring_radius

ERR_CMA = 0
ERR_RDE = 1
ERR_DD  = 2

DD_GAIN = 512

# Acquisition state code of ACQ_TRACK, as dl_mon numbers its states
STATE_TRACK = 6


def err_table():
    k = np.arange(256)
    cos = np.floor(256 * np.cos(2 * math.pi * k / 256) + 0.5).astype(np.int64)
    sin = np.floor(256 * np.sin(2 * math.pi * k / 256) + 0.5).astype(np.int64)
    return cos, sin


ERR_COS, ERR_SIN = err_table()


def block_mode(cfg, ctl_mode):
    mode = cfg.err_mode if cfg.err_force else ctl_mode
    return mode if mode in (ERR_RDE, ERR_DD) else ERR_CMA


def symbol_mode(cfg, ctl_mode, state, fmt):
    """Mode of a symbol of format fmt: err_mode when forced, CMA for QPSK,
    and for 16QAM and 64QAM DD-LMS in ACQ_TRACK and ctl.err_mode otherwise."""
    if cfg.err_force:
        return block_mode(cfg, ctl_mode)
    if not is_qam(fmt):
        return ERR_CMA
    return ERR_DD if state == STATE_TRACK else block_mode(cfg, ctl_mode)


def lane_modes(cfg, ctl_mode, state, fmt):
    """symbol_mode of every output and lane of a block."""
    return by_lane_format(fmt, lambda f: np.int64(symbol_mode(cfg, ctl_mode, state, f)))


def rotate_back(u, theta):
    k = ((np.asarray(theta, dtype=np.int64) + 128) >> 8) % 256
    c, s = ERR_COS[k], ERR_SIN[k]
    v_re = u[..., 0] * c - u[..., 1] * s
    v_im = u[..., 0] * s + u[..., 1] * c
    v = np.empty(v_re.shape + (2,), dtype=np.int64)
    v[..., 0] = v_re
    v[..., 1] = v_im
    return sat((v + (1 << 17)) >> 18, 8)


def modulus_vector(r, radius):
    q = (r[..., 0] ** 2 + r[..., 1] ** 2) >> 6
    if callable(radius):
        radius = radius(q)
    return r * (q - radius)[..., None]


def cma_error(r, theta, radius):
    """r: [pol][sym][rail], theta: [pol][sym]. Returns e [pol][sym][rail]."""
    return rotate_back(modulus_vector(r, radius), theta)


def known_marks(mark, shape):
    """Symbols marked as header or pilot, none when no marks are given."""
    if mark is None:
        return np.zeros(shape, dtype=bool)
    mark = np.asarray(mark)
    return (mark == MARK_HEADER) | (mark == MARK_PILOT)


def mode_vector(mode, r, dec, cfg, lanes=None, mark=None):
    """lanes = (fmt, cma_radius) of each output and lane, those of cfg by
    default. Known symbols take their reference point and ring."""
    fmt, radius = lanes if lanes is not None else (cfg.fmt, cfg.cma_radius)
    known = known_marks(mark, r.shape[:-1])
    if mode == ERR_RDE:
        return modulus_vector(r, lambda q: np.where(known, KNOWN_RING,
                                                    by_lane_format(fmt, lambda f: ring_radius(q, f))))
    if mode == ERR_DD:
        d = np.where(known[..., None], known_point(r), by_lane_format(fmt, lambda f: decision_value(dec, f)))
        return (r - d) * DD_GAIN
    return modulus_vector(r, radius)


class Err:
    def __init__(self, build):
        self.outputs = deque([None] * LAT_ERR)

    def step(self, cpr_out, eq_run, cfg, ctl_mode=ERR_CMA, lanes=None, state=None):
        """state is ctl.state of the step, the mode of each symbol following
        the format of its lane (lanes, or cfg.fmt for the whole block)."""
        result = None
        if cpr_out is not None:
            mark = getattr(cpr_out, "ksb_mark", None)
            fmt = lanes[0] if lanes is not None else np.full(cpr_out.r.shape[:-1], cfg.fmt, dtype=np.int64)
            modes = np.broadcast_to(lane_modes(cfg, ctl_mode, state, fmt), cpr_out.r.shape[:-1])
            u = np.zeros_like(cpr_out.r)
            for mode in np.unique(modes):
                vector = mode_vector(int(mode), cpr_out.r, cpr_out.dec, cfg, lanes, mark)
                u = np.where((modes == mode)[..., None], vector, u)
            e = rotate_back(u, cpr_out.theta)
            result = (cpr_out.sb.seq, bool(eq_run), e)
        self.outputs.append(result)
        return self.outputs.popleft()
