# =============================================================================
# ted.py : bit-true model of dl_ted, Gardner loop and timing NCO
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .fixed import sat

FRAC       = 24
S_MIN      = 16609444
S_MAX      = 21053440
R_WIDTH    = 26
LOOP_DELAY = 7
S_TO_NCO   = 3
NCO_START  = 14
LOCK_RESET = 65535


@dataclass
class NcoFields:
    count: int
    on_time: int
    base: np.ndarray
    mu: np.ndarray
    lock: int


def idle_fields(itp_lanes, lock):
    zeros = np.zeros(itp_lanes, dtype=np.int64)
    return NcoFields(0, 1, zeros, zeros.copy(), lock)


class Ted:
    """One call of step() per sample step, numbered from 1 after reset."""

    def __init__(self, build):
        self.build = build
        self.lanes = build.lanes
        self.cnt_lo = (4 * self.lanes) // 5 - 1
        self.cnt_hi = self.lanes + 2
        self.r = 2 << FRAC
        self.on_time = 1
        self.prev_count = 0
        self.errors = {}
        self.s_reg = {}
        self.s_raw = 1 << FRAC
        self.amp = None
        self.p_reg = 0
        self.p_hold = 0
        self.d_reg = 0
        self.i_reg = 0
        self.gain_shift = 15 - 2 * (self.lanes.bit_length() - 1)
        self.tail = np.zeros((2, 2, 2), dtype=np.int64)
        self.filter = LOCK_RESET
        self.counts = {}
        self.hi = False
        self.lo = False
        self.clamp = 0
        self.step_index = 0

    @property
    def lock(self):
        return min(self.filter >> 4, 255)

    # -------------------------------------------------------------------------
    # Gardner detector on the interpolants presented in this step
    # -------------------------------------------------------------------------
    def detect(self, count, on_time, data):
        if count == 0:
            return 0
        ext = np.concatenate([self.tail, data[:, :count]], axis=1)
        self.tail = ext[:, -2:].copy()

        # Interpolants that open a detector term, 0, 2, .. or 1, 3, ..
        first = 0 if on_time else 1
        if first >= count:
            return 0
        d = ext[:, first:count:2] - ext[:, first + 2:count + 2:2]
        mid = ext[:, first + 1:count + 1:2]
        return int(np.sum(d * mid))

    # -------------------------------------------------------------------------
    # One sample step
    # -------------------------------------------------------------------------
    def step(self, itp_count, itp_on_time, itp_data, cfg, run):
        self.step_index += 1
        t = self.step_index

        self.errors[t] = self.detect(itp_count, itp_on_time, itp_data)
        self.counts[t] = itp_count
        error = self.errors.pop(t - LOOP_DELAY, 0)
        error_count = self.counts.pop(t - LOOP_DELAY, 0)

        # NCO fields for block t - 14 use S loaded three steps ago
        if t >= NCO_START:
            fields = self._nco(self.s_reg.get(t - S_TO_NCO, 1 << FRAC))
        else:
            fields = idle_fields(self.build.itp_lanes, 0)

        # The integrator holds while the previous step was clipped and its
        # increment points further past the limit
        hold = (self.hi and self.d_reg > 0) or (self.lo and self.d_reg < 0)

        # Clip of the raw step formed in the previous step
        s_new = min(max(self.s_raw, S_MIN), S_MAX)
        self.hi = self.s_raw > S_MAX
        self.lo = self.s_raw < S_MIN
        self.clamp = int(self.hi or self.lo)
        self.s_reg[t] = s_new
        self.s_reg.pop(t - S_TO_NCO - 1, None)

        # Raw step from P of two steps ago and I after the previous update
        self.s_raw = cfg.sps * 512 + self.p_hold + (self.i_reg >> 8)

        # Integrator adds the D formed in the previous step, and clears
        # while the loop is stopped
        if not run:
            self.i_reg = 0
        elif not hold:
            self.i_reg = int(sat(self.i_reg + self.d_reg, 31))
        self.p_hold = self.p_reg

        # Loop filter terms, error scaled by 2^G
        active = run and not cfg.ted_freeze
        if active:
            self.p_reg = int(sat((error << self.gain_shift) >> cfg.ted_kp_shift, 26))
            self.d_reg = (error << (self.gain_shift + 8)) >> cfg.ted_ki_shift
        else:
            self.p_reg = 0
            self.d_reg = 0

        # Lock metric, filtered one step after its magnitude is formed
        if self.amp is not None:
            self.filter = self.filter + ((self.amp - self.filter) >> 4)
        self.amp = min(abs(error) >> (self.lanes.bit_length() - 1 + 2), 65535) if error_count > 0 else None

        fields.lock = self.lock
        return fields

    def _nco(self, s):
        lanes = self.lanes
        span = lanes << FRAC
        need = span - self.r
        c = -(-need // s) if need > 0 else 0
        c = min(max(c, self.cnt_lo), self.cnt_hi)
        tau = self.r + np.arange(c, dtype=np.int64) * s
        base = np.zeros(self.build.itp_lanes, dtype=np.int64)
        mu = np.zeros(self.build.itp_lanes, dtype=np.int64)
        base[:c] = tau >> FRAC
        mu[:c] = (tau >> 14) & 1023
        on_time = self.on_time ^ (self.prev_count & 1)
        self.r = (self.r + c * s - span) & ((1 << R_WIDTH) - 1)
        self.on_time = on_time
        self.prev_count = c
        return NcoFields(c, on_time, base, mu, 0)
