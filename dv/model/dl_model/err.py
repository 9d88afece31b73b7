# =============================================================================
# err.py : bit-true model of dl_err, CMA error in the equalizer frame
# =============================================================================

import math
from collections import deque

import numpy as np

from .fixed import sat
from .params import LAT_ERR


def err_table():
    k = np.arange(256)
    cos = np.floor(256 * np.cos(2 * math.pi * k / 256) + 0.5).astype(np.int64)
    sin = np.floor(256 * np.sin(2 * math.pi * k / 256) + 0.5).astype(np.int64)
    return cos, sin


ERR_COS, ERR_SIN = err_table()


def cma_error(r, theta, radius):
    """r: [pol][sym][rail], theta: [pol][sym]. Returns e [pol][sym][rail]."""
    power = r[..., 0] ** 2 + r[..., 1] ** 2
    dev = (power >> 6) - radius
    u = r * dev[..., None]
    k = ((np.asarray(theta, dtype=np.int64) + 128) >> 8) % 256
    c, s = ERR_COS[k], ERR_SIN[k]
    v_re = u[..., 0] * c - u[..., 1] * s
    v_im = u[..., 0] * s + u[..., 1] * c
    v = np.stack([v_re, v_im], axis=-1)
    return sat((v + (1 << 17)) >> 18, 8)


class Err:
    def __init__(self, build):
        self.outputs = deque([None] * LAT_ERR)

    def step(self, cpr_out, eq_run, cfg):
        result = None
        if cpr_out is not None:
            e = cma_error(cpr_out.r, cpr_out.theta, cfg.cma_radius)
            result = (cpr_out.sb.seq, bool(eq_run), e)
        self.outputs.append(result)
        return self.outputs.popleft()
