# =============================================================================
# foe.py : bit-true model of dl_foe and the carrier arithmetic
# =============================================================================

from collections import deque
from dataclasses import dataclass, replace
import math

import numpy as np

from .fixed import sat
from .params import HDR_LEN, LAT_FOE
from .qam import is_qam

MARK_DATA   = 0
MARK_HEADER = 1
MARK_PILOT  = 2

CORDIC_T = [int(math.floor(65536 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5)) for i in range(14)]
QUARTER = np.floor(1024 * np.cos(2 * math.pi * np.arange(257) / 1024) + 0.5).astype(np.int64)

UPDATE_DELAY = 23
NCO_DELAY    = 25
F_LAG        = 2
AVERAGE_SHIFT = 4
WEIGHT_STEPS  = (5931642, 8388608, 11863283)
LOOP_FRAC    = 16
LOOP_LIMIT   = 4095 << LOOP_FRAC
UPDATE_HOLD  = 1 << 30
GEAR_START   = 6
DA_DELAY     = 21
PERR_RESET   = (1 << 19) - 1
HDR_AVG_MAX  = 4
HDR_SHIFT    = 8


# =============================================================================
# Shared arithmetic
# =============================================================================
def rnd(value, shift):
    return (np.asarray(value, dtype=np.int64) + (1 << (shift - 1))) >> shift


def rnd_by(value, shift):
    """Round to nearest by a shift that varies per element."""
    value = np.asarray(value, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    return (value + (np.int64(1) << (shift - 1))) >> shift


def _table():
    k = np.arange(1024)
    q = k >> 8
    m = k & 255
    c0 = QUARTER[m]
    s0 = QUARTER[256 - m]
    cos = np.select([q == 0, q == 1, q == 2], [c0, -s0, -c0], s0)
    sin = np.select([q == 0, q == 1, q == 2], [s0, c0, -s0], -c0)
    return cos, sin


COS_TABLE, SIN_TABLE = _table()


def sincos(phase):
    k = ((np.asarray(phase, dtype=np.int64) + 32) >> 6) % 1024
    return COS_TABLE[k], SIN_TABLE[k]


def derotate(x, phase):
    """Rotate x [..., rail] by -phase with the table values."""
    c, s = sincos(phase)
    re = sat(rnd(x[..., 0] * c + x[..., 1] * s, 10), 10)
    im = sat(rnd(x[..., 1] * c - x[..., 0] * s, 10), 10)
    return np.stack([re, im], axis=-1)


def bit_length(value):
    """Bit length of non-negative integers below 2^53."""
    return np.frexp(np.asarray(value, dtype=np.int64).astype(np.float64))[1].astype(np.int64)


def ones_magnitude(value):
    value = np.asarray(value, dtype=np.int64)
    return np.where(value < 0, ~value, value)


def vector_angle_scalar(x, y):
    """Pipelined CORDIC in vectoring mode on Python integers."""
    x, y = int(x), int(y)
    b = ((~x if x < 0 else x) | (~y if y < 0 else y)).bit_length()
    if b > 16:
        x >>= b - 16
        y >>= b - 16
    a = 0
    if x < 0:
        x, y, a = -x, -y, 32768
    for i, t in enumerate(CORDIC_T):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + t
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - t
    return a % 65536


def vector_angle(x, y):
    """Pipelined CORDIC in vectoring mode, vectorized over arrays."""
    x = np.array(x, dtype=np.int64, ndmin=1)
    y = np.array(y, dtype=np.int64, ndmin=1)
    if x.size <= 16:
        flat = [vector_angle_scalar(u, v) for u, v in zip(x.ravel().tolist(), y.ravel().tolist())]
        return np.array(flat, dtype=np.int64).reshape(x.shape)
    b = bit_length(ones_magnitude(x) | ones_magnitude(y))
    shift = np.maximum(b - 16, 0)
    x = x >> shift
    y = y >> shift
    negative = x < 0
    flip = 1 - 2 * negative.astype(np.int64)
    x = x * flip
    y = y * flip
    a = negative.astype(np.int64) * 32768
    for i, t in enumerate(CORDIC_T):
        sign = 2 * (y >= 0).astype(np.int64) - 1
        x, y = x + sign * (y >> i), y - sign * (x >> i)
        a = a + sign * t
    return a % 65536


def header_weight(j):
    """Least-squares weight of the product of header symbol j."""
    return (j * (HDR_LEN - j)) >> 4


def signed16(value):
    value = np.asarray(value, dtype=np.int64) % 65536
    return np.where(value >= 32768, value - 65536, value)


def complex_square(a):
    re = a[..., 0] * a[..., 0] - a[..., 1] * a[..., 1]
    im = 2 * a[..., 0] * a[..., 1]
    return np.stack([re, im], axis=-1)


# =============================================================================
# Known symbols
# =============================================================================
def superframe_marks(position, period, groups):
    """Mark and pilot index of superframe positions."""
    position = np.asarray(position, dtype=np.int64)
    header = position < HDR_LEN
    offset = position - HDR_LEN
    pilot = ~header & (offset % period == 0)
    mark = np.where(header, MARK_HEADER, np.where(pilot, MARK_PILOT, MARK_DATA))
    return mark, np.where(header, position, offset // period)


def quadrant(code):
    """Quarter turns of a known symbol from the first quadrant."""
    code = int(code)
    return 2 * (code >> 1) + ((code & 1) ^ (code >> 1))


def known_points(code):
    """h of 2-bit known symbols, [..., rail] in +-1."""
    code = np.asarray(code, dtype=np.int64)
    return np.stack([1 - 2 * (code & 1), 1 - 2 * ((code >> 1) & 1)], axis=-1)


def known_symbol(bank_bits, output_sequence, mark, index):
    """2-bit known symbol from a pilot bank held as an int."""
    if mark == MARK_HEADER:
        bit = 128 * output_sequence + 2 * int(index)
    elif mark == MARK_PILOT:
        bit = 256 + 256 * output_sequence + 2 * int(index)
    else:
        return 0
    return (bank_bits >> bit) & 3


@dataclass
class FoeOut:
    seq: int
    sb: object
    data: np.ndarray
    ksb_mark: np.ndarray
    ksb_known: np.ndarray
    phase: np.ndarray
    live: bool
    position: np.ndarray = None


class Foe:
    """Step b takes the dl_mimo output presented in step b (blocks from 1)."""

    def __init__(self, build):
        self.build = build
        self.symbols = build.symbols
        self.block = 0
        self.prev = np.zeros((2, 2, 2), dtype=np.int64)
        self.average = np.zeros(2, dtype=np.int64)
        self.pending = {}
        self.integ = 0
        self.word = 0
        self.updates = 0
        self.freq = 0
        self.w_hist = {}
        self.phi = 0
        self.clamp = 0
        self.outputs = deque([None] * LAT_FOE)
        self.mapping = None
        self.map_taken = None
        self.lane0 = None
        self.last_seq = None
        self.last_frame = None
        self.foe_bank = 0

        # Data-aided detector
        self.freq_end = {}
        self.cfg_of = {}
        self.loaded = 0
        self.loaded_end = {}
        self.perr_filter = PERR_RESET
        self.collect_sum = np.zeros(2, dtype=np.int64)
        self.headers = 0
        self.collecting = ["idle", "idle"]
        self.da_prev = None
        self.da_events = {}
        self.map_out_step = None
        self.loaded_start = 0

        # Settled-frequency tag and frequency-lock windows
        self.final = 0
        self.final_end = {}
        self.clear_lock()

    def detector(self, y, live):
        ext = np.concatenate([self.prev, y], axis=1)
        self.prev = y[:, -2:].copy()
        cur, old = ext[:, 2:], ext[:, :-2]
        d_re = cur[..., 0] * old[..., 0] + cur[..., 1] * old[..., 1]
        d_im = cur[..., 1] * old[..., 0] - cur[..., 0] * old[..., 1]
        b = bit_length(ones_magnitude(d_re) | ones_magnitude(d_im))
        down = np.maximum(b - 12, 0)
        up = np.maximum(12 - b, 0)
        n_re = (d_re >> down) << up
        n_im = (d_im >> down) << up
        dn = np.stack([n_re, n_im], axis=-1)
        # Square with an extra halving above m = 2^24, then a fourth power
        # scaled by half octaves of m
        m = n_re * n_re + n_im * n_im
        h = (m >= (1 << 24)).astype(np.int64)
        s = rnd_by(complex_square(dn), 12 + 2 * h[..., None])
        k = sum(((m >> (2 * h)) >= step).astype(np.int64) for step in WEIGHT_STEPS)
        z = rnd_by(complex_square(s), 10 + k[..., None])
        total = z.reshape(-1, 2).sum(axis=0)

        # Vector average of the block sums, held in void blocks
        if live:
            self.average = self.average - (self.average >> AVERAGE_SHIFT) + total
        return int(vector_angle(self.average[0], self.average[1])[0])

    def update(self, b, angle, cfg, run):
        f_lag = self.freq_end.get(self.block - F_LAG, 0)
        if run and not cfg.foe_freeze:
            e = int(signed16(angle - 8 * f_lag)) >> 3
            self.lock_test(cfg, e)
            gear = min(cfg.foe_ki_shift, max(GEAR_START, self.updates.bit_length() - 1))
            ei = (e << LOOP_FRAC) >> gear
            ep = (e << LOOP_FRAC) >> cfg.foe_kp_shift
            self.updates = min(self.updates + 1, UPDATE_HOLD)
            integ_old = self.integ
            integ = integ_old + ei
            word = integ_old + ei + ep
            self.integ = min(max(integ, -LOOP_LIMIT), LOOP_LIMIT)
            self.word = min(max(word, -LOOP_LIMIT), LOOP_LIMIT)
            self.clamp = int(self.integ != integ or self.word != word)
            self.freq = self.word >> LOOP_FRAC

    def lock_test(self, cfg, error=0):
        """Window of C updates on the frequency before each update and the
        detector error of the update. The tag is set by the second of two
        windows in a row that pass."""
        n = cfg.foe_lock_len + 5
        freq_sum = self.lock_freq_sum + self.freq
        error_sum = self.lock_error_sum + error
        if self.lock_count + 1 < 1 << n:
            self.lock_count += 1
            self.lock_freq_sum = freq_sum
            self.lock_error_sum = error_sum
            return
        mean = freq_sum >> n
        bound = 1 << cfg.foe_lock_th
        passed = (self.lock_valid and abs(mean - self.lock_mean) <= bound
                  and abs(error_sum) <= 1 << (cfg.foe_lock_th + n + 1))
        if passed and self.lock_passed:
            self.final = 1
        self.lock_passed = passed
        self.lock_mean = mean
        self.lock_valid = True
        self.lock_count = 0
        self.lock_freq_sum = 0
        self.lock_error_sum = 0

    def clear_lock(self):
        self.lock_count = 0
        self.lock_freq_sum = 0
        self.lock_error_sum = 0
        self.lock_mean = 0
        self.lock_valid = False
        self.lock_passed = False

    def pilot_update(self, e, cfg):
        # A pilot error is a phase and adds nothing to the error sum
        self.lock_test(cfg)
        ei = (e << LOOP_FRAC) >> cfg.foe_ki_shift
        ep = (e << LOOP_FRAC) >> cfg.foe_kp_shift
        integ_old = self.integ
        integ = integ_old + ei
        word = integ_old + ei + ep
        self.integ = min(max(integ, -LOOP_LIMIT), LOOP_LIMIT)
        self.word = min(max(word, -LOOP_LIMIT), LOOP_LIMIT)
        self.clamp = int(self.integ != integ or self.word != word)
        self.freq = self.word >> LOOP_FRAC
        self.perr_filter = self.perr_filter - (self.perr_filter >> 3) + abs(e)

    def clear_loop(self):
        self.integ = 0
        self.word = 0
        self.updates = 0
        self.freq = 0
        self.clamp = 0
        self.final = 0
        self.clear_lock()

    def load(self, c):
        word = self.word + (int(signed16(c)) << LOOP_FRAC)
        clipped = min(max(word, -LOOP_LIMIT), LOOP_LIMIT)
        self.integ = self.word = clipped
        self.clamp = int(clipped != word)
        self.freq = self.word >> LOOP_FRAC
        self.loaded = 1
        self.clear_lock()

    @property
    def perr(self):
        return self.perr_filter >> 3

    def step(self, mimo_out, cfg, foe_run, map_state, pilot_banks):
        self.block += 1
        b = self.block
        live = mimo_out is not None and mimo_out[1].live

        self.cfg_of[b] = cfg
        self.cfg_of.pop(b - 2 * NCO_DELAY, None)
        self.loaded_start = self.loaded

        # Data-aided load or pilot update from block b - 21, which displaces
        # the detector update from block b - 23
        event = self.da_events.pop(b - DA_DELAY, None)
        if b - UPDATE_DELAY in self.pending:
            angle, block_cfg = self.pending.pop(b - UPDATE_DELAY)
            if not is_qam(block_cfg.fmt) and event is None:
                self.update(b - UPDATE_DELAY, angle, block_cfg, foe_run)
        if event is not None and foe_run:
            kind, value, block_cfg = event
            if kind == "load" and not self.loaded:
                self.load(value)
            elif kind == "pilot":
                self.pilot_update(value, block_cfg)

        # The loop starts from its reset state in every acquisition attempt
        if not foe_run:
            self.clear_loop()
        self.final_end[b] = self.final
        self.final_end.pop(b - 8, None)
        self.freq_end[b] = self.freq
        self.freq_end.pop(b - 8, None)

        # NCO frequency of this block holds updates up to block b - 25
        w = self.freq_end.get(b - NCO_DELAY + UPDATE_DELAY, 0) if b - NCO_DELAY >= 1 else 0
        if live:
            y = mimo_out[0]
            sb = mimo_out[1]
        else:
            y = np.zeros((2, self.symbols, 2), dtype=np.int64)
            sb = mimo_out[1] if mimo_out is not None else None
        angle = self.detector(y, live)
        if live:
            self.pending[b] = (angle, cfg)

        lanes = np.arange(self.symbols)
        phase = (self.phi + lanes * w) % 65536
        self.phi = (self.phi + self.symbols * w) % 65536
        data = derotate(y, phase[None, :])

        mark, known, position = self.known(sb, cfg, map_state, pilot_banks)
        result = FoeOut(sb.seq if sb is not None else None, sb, data, mark, known, phase, live, position)
        self.outputs.append(result)
        out = self.outputs.popleft()
        if out is not None and out.sb is not None:
            out.sb = replace(out.sb, fo_final=self.final_end.get(b - LAT_FOE - 2, 0))
        self.data_aided(out, b, foe_run)
        self.loaded_end[b] = self.loaded
        self.loaded_end.pop(b - 8, None)
        return out

    # -------------------------------------------------------------------------
    # Data-aided detector on the output block of step b
    # -------------------------------------------------------------------------
    def data_aided(self, out, b, foe_run=1):
        block = b - LAT_FOE

        # A step with foe_run low restarts the collection as a mapping does
        mapped = self.map_out_step == b or not foe_run
        loaded = 0 if mapped else self.loaded_start
        if mapped:
            self.collecting = ["idle", "idle"]
            self.collect_sum[:] = 0
            self.headers = 0
        event = None
        if out is not None and out.sb is not None and out.position is not None:
            cfg = self.cfg_of.get(block)
            completion = None
            if loaded:
                self.collecting = ["idle", "idle"]
            else:
                headers = 1 << min(cfg.foe_hdr_avg, HDR_AVG_MAX) if cfg is not None else 1
                completion = self.collect(out, headers)
            # A request is due for a live QAM block without foe_freeze, and
            # displaces the detector update even when N or foe_run stop it
            if out.live and cfg is not None and is_qam(cfg.fmt) and not cfg.foe_freeze:
                pilots = out.ksb_mark[0] == MARK_PILOT
                if completion is not None:
                    event = ("load", completion, cfg)
                elif pilots.any() and self.loaded_end.get(block - 2, 0):
                    h = known_points(out.ksb_known[0])
                    r = out.data[0]
                    re = int(np.sum((r[:, 0] * h[:, 0] + r[:, 1] * h[:, 1])[pilots]))
                    im = int(np.sum((r[:, 1] * h[:, 0] - r[:, 0] * h[:, 1])[pilots]))
                    e = int(signed16(vector_angle_scalar(re, im)))
                    event = ("pilot", e, cfg)
        if out is not None:
            self.da_prev = (out.data[:, -1].copy(), out.ksb_known[:, -1].copy())
        else:
            self.da_prev = None
        if event is not None:
            self.da_events[block] = event
        if mapped:
            self.loaded = 0
            self.perr_filter = PERR_RESET

    def collect(self, out, headers=1):
        """Header products of both outputs. Returns the angle once the products
        of the given number of whole headers are summed."""
        s = self.symbols
        if self.da_prev is None:
            prev_r = np.zeros((2, 2), dtype=np.int64)
            prev_known = np.zeros(2, dtype=np.int64)
        else:
            prev_r, prev_known = self.da_prev
        r = np.concatenate([prev_r[:, None], out.data], axis=1)
        known = np.concatenate([prev_known[:, None], out.ksb_known], axis=1)
        done_in_block = False
        for o in range(2):
            for lane in range(s):
                if out.ksb_mark[o, lane] != MARK_HEADER:
                    continue
                j = int(out.position[o, lane])
                state = self.collecting[o]
                if state == "idle" and j == 0:
                    self.collecting[o] = "collect"
                elif state == "collect" and j >= 1:
                    cur, old = r[o, lane + 1], r[o, lane]
                    re = int(cur[0] * old[0] + cur[1] * old[1])
                    im = int(cur[1] * old[0] - cur[0] * old[1])
                    turn = (quadrant(known[o, lane + 1]) - quadrant(known[o, lane])) % 4
                    for _ in range(turn):
                        re, im = im, -re
                    weight = header_weight(j)
                    self.collect_sum += (re * weight, im * weight)
                    if j == HDR_LEN - 1:
                        self.collecting[o] = "done"
                        done_in_block = True
        if done_in_block and self.collecting == ["done", "done"]:
            self.collecting = ["idle", "idle"]
            if self.headers + 1 < headers:
                self.headers += 1
                return None
            angle = vector_angle_scalar(*(int(v) >> HDR_SHIFT for v in self.collect_sum.tolist()))
            self.collect_sum[:] = 0
            self.headers = 0
            return angle
        return None

    # -------------------------------------------------------------------------
    # Known-symbol sideband
    # -------------------------------------------------------------------------
    def known(self, sb, cfg, map_state, pilot_banks):
        symbols = self.symbols
        mark = np.zeros((2, symbols), dtype=np.int64)
        known = np.zeros((2, symbols), dtype=np.int64)
        self.foe_bank = cfg.pilot_bank
        if sb is None:
            return mark, known, None
        frame = (cfg.pilot_period, cfg.pilot_groups, cfg.superframe_len)

        # Lane 0 advances by S per block modulo the L of the block before
        if self.lane0 is not None and self.last_seq is not None:
            blocks = (sb.seq - self.last_seq) % 65536
            self.lane0 = [(p + blocks * symbols) % self.last_frame[2] for p in self.lane0]
        if sb.live and map_state is not None:
            valid, target, hdr_sel, pos = map_state
            if valid and sb.seq == target and self.map_taken != target:
                self.map_taken = target
                self.mapping = list(hdr_sel)
                self.lane0 = list(pos)
                self.map_out_step = self.block + LAT_FOE

        # A change of P or M keeps the mapping only in the header of both outputs
        changed = sb.live and self.last_frame is not None and frame[:2] != self.last_frame[:2]
        if changed and self.mapping is not None and not all(p < HDR_LEN for p in self.lane0):
            self.mapping = None
        self.last_frame = frame
        self.last_seq = sb.seq
        if self.mapping is None:
            return mark, known, None

        hdr_sel = self.mapping
        length = frame[2]
        bank = pilot_banks[cfg.pilot_bank]
        positions = np.zeros((2, symbols), dtype=np.int64)
        for out in range(2):
            position = (self.lane0[out] + np.arange(symbols)) % length
            m, index = superframe_marks(position, cfg.pilot_period, cfg.pilot_groups)
            mark[out] = m
            known[out] = [known_symbol(bank, hdr_sel[out], m[i], index[i]) for i in range(symbols)]
            positions[out] = position
        return mark, known, positions
