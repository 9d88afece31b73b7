# =============================================================================
# mon.py : bit-true model of dl_mon acquisition and noise variance
# =============================================================================

from collections import deque
from dataclasses import dataclass

import numpy as np

from .err import ERR_CMA, ERR_DD, ERR_RDE
from .foe import MARK_HEADER
from .fixed import seq_add
from .qam import is_qam

ACQ_AGC    = 0
ACQ_TIMING = 1
ACQ_CMA    = 2
ACQ_RDE    = 3
ACQ_FRAME  = 4
ACQ_FOE_DA = 5
ACQ_TRACK  = 6

NEXT_STATE = {
    ACQ_AGC:    ACQ_TIMING,
    ACQ_TIMING: ACQ_CMA,
    ACQ_CMA:    ACQ_FRAME,
    ACQ_RDE:    ACQ_FRAME,
    ACQ_FRAME:  ACQ_TRACK,
    ACQ_FOE_DA: ACQ_TRACK,
}
NEXT_STATE_QAM = {**NEXT_STATE, ACQ_CMA: ACQ_RDE, ACQ_FRAME: ACQ_FOE_DA}

# agc_run, ted_run, eq_run, foe_run, frame_run, track
CONTROLS = {
    ACQ_AGC:    (1, 0, 0, 0, 0, 0),
    ACQ_TIMING: (1, 1, 0, 0, 0, 0),
    ACQ_CMA:    (1, 1, 1, 0, 0, 0),
    ACQ_RDE:    (1, 1, 1, 0, 0, 0),
    ACQ_FRAME:  (1, 1, 1, 1, 1, 0),
    ACQ_FOE_DA: (1, 1, 1, 1, 1, 0),
    ACQ_TRACK:  (1, 1, 1, 1, 1, 1),
}

SLIP_WINDOW = 1024
LEVEL_DELAY = 2

# Separation test of ACQ_CMA
KICK_NONE    = 0
KICK_REAL    = 1
KICK_CPLX    = 2
POWER_SHIFT  = 7
POWER_DELAY  = 4
SEP_WINDOW   = 256
SEP_DECISION = 3


def error_mode(state, fmt):
    """QPSK keeps CMA in every state."""
    if not is_qam(fmt) or state in (ACQ_AGC, ACQ_TIMING, ACQ_CMA):
        return ERR_CMA
    return ERR_DD if state == ACQ_TRACK else ERR_RDE


def output_powers(cpr):
    """P, Q and R of one block on cpr, zero for a void block."""
    if cpr is None or not cpr.live or cpr.sb is None or not cpr.sb.live:
        return 0, 0, 0
    r = np.asarray(cpr.r, dtype=np.int64)
    power = (r[..., 0] * r[..., 0] + r[..., 1] * r[..., 1]) >> POWER_SHIFT
    return int(power[0].sum()), int(power[1].sum()), int((power[0] * power[1]).sum())


@dataclass
class Controls:
    state: int = ACQ_AGC
    agc_run: int = 1
    ted_run: int = 0
    eq_run: int = 0
    eq_init: int = 0
    eq_kick: int = KICK_NONE
    foe_run: int = 0
    frame_run: int = 0
    track: int = 0
    err_mode: int = ERR_CMA
    nv: int = 0
    smp_pend: int = 0
    smp_target: int = 0


class Mon:
    def __init__(self, build, cfg):
        self.build = build
        tree = -(-(build.symbols.bit_length() - 1) // 2)
        self.nv_lat = 6 + tree
        self.snr_lat = 7 + tree
        self.state = ACQ_AGC
        self.count = 0
        self.ctl = Controls(nv=cfg.nv_default)
        self.nv_valid = False
        self.sums = None
        self.candidates = []
        self.snr_fail_at = []
        self.steps = 0
        self.slip_count = 0
        self.window_left = 0
        self.loss_seen = False
        self.cslip_seen = False
        self.unlocked = 0
        self.restarts = 0
        self.lane_bits = (2 * build.symbols).bit_length() - 1
        self.levels = deque([0] * LEVEL_DELAY)
        self.window_sum = 0
        self.window_count = 0
        self.window_closed = False
        self.window_mean = 0
        self.sep_shift = 8 + build.symbols.bit_length() - 1
        self.powers = deque([(0, 0, 0)] * POWER_DELAY)
        self.sep_sums = [0, 0, 0]
        self.sep_count = 0
        self.sep_decisions = deque()
        self.kicks = 0
        self.sep_windows = []
        self.sep_ok = False

    def note_loss(self):
        self.loss_seen = True

    def note_cslip(self):
        self.cslip_seen = True

    def step(self, frm, agc_settled, frame_lock, cfg, err=None, foe_loaded=1, foe_perr=0, foe_final=1, cpr=None):
        """One frm.step. Returns the controls for the next step.

        err is the dl_err output (seq, valid, e) of the step, foe_loaded,
        foe_perr and foe_final the dl_foe status, cpr the block on the cpr
        port in the step.
        """
        self.steps += 1
        self.count = min(self.count + 1, 65535)
        ctl = self.ctl
        ctl.eq_init = 0
        ctl.eq_kick = KICK_NONE
        seq = frm.sb.seq if frm is not None and frm.sb is not None else 0
        ted_lock = frm.sb.ted_lock if frm is not None and frm.sb is not None else 0
        qam = is_qam(cfg.fmt)

        self._estimate(frm, cfg)

        state = self.state
        new_state = state
        restart = False
        if state == ACQ_TRACK:
            restart = self.loss_seen
            if cfg.slip_burst:
                if self.window_left == 0:
                    self.window_left = SLIP_WINDOW
                    self.slip_count = 0
                if frm is not None and frm.sb is not None and frm.sb.slip:
                    self.slip_count += 1
                if self.cslip_seen:
                    self.slip_count += 1
                self.window_left -= 1
                if self.slip_count >= cfg.slip_burst:
                    restart = True
            if self.steps in self.snr_fail_at:
                restart = True
            # Lock lapse: no superframe lock for the ACQ_FRAME timeout
            self.unlocked = 0 if frame_lock else min(self.unlocked + 1, 65535)
            if cfg.timeout[ACQ_FRAME] and self.unlocked >= cfg.timeout[ACQ_FRAME]:
                restart = True
        else:
            lock = {
                ACQ_AGC: bool(agc_settled),
                ACQ_TIMING: ted_lock < cfg.ted_lock_thresh,
                ACQ_CMA: self.sep_ok,
                ACQ_RDE: self.window_closed and self.window_mean <= cfg.rde_thresh,
                ACQ_FRAME: bool(frame_lock) and (qam or bool(foe_final)),
                ACQ_FOE_DA: bool(foe_loaded) and foe_perr <= cfg.da_bound,
            }.get(state, False)
            if self.count >= cfg.dwell[state] and lock:
                new_state = (NEXT_STATE_QAM if qam else NEXT_STATE)[state]
            elif cfg.timeout[state] and self.count >= cfg.timeout[state]:
                restart = True
        self.loss_seen = False
        self.cslip_seen = False
        self.snr_fail_at = [s for s in self.snr_fail_at if s > self.steps]

        # Error level of this step, entering the window two steps later
        level = 0 if err is None or not err[1] else int(np.abs(err[2]).sum())
        self.levels.append(level)
        entering = self.levels.popleft()
        self.powers.append(output_powers(cpr))
        powers = self.powers.popleft()
        decision = None
        if self.sep_decisions and self.sep_decisions[0][0] == self.steps:
            decision = self.sep_decisions.popleft()[1]

        # Output release, delayed by the ACQ_TRACK dwell for 16QAM and 64QAM
        dwelt = self.count if state == ACQ_TRACK else 0
        state_next = ACQ_AGC if restart else new_state
        track = state_next == ACQ_TRACK and (bool(ctl.track) or not qam or dwelt >= cfg.dwell[ACQ_TRACK])

        if restart:
            self._enter(ACQ_AGC, seq)
        elif new_state != state:
            self._enter(new_state, seq)
        else:
            self.window_sum += entering
            self.window_count += 1
            # A commit that shrinks rde_window below the count closes it now
            if self.window_count >= 1 << cfg.rde_window:
                self.window_mean = self.window_sum >> (cfg.rde_window + self.lane_bits)
                self.window_closed = True
                self.window_sum = self.window_count = 0
            self._separation(powers)
            if decision is not None:
                self.sep_ok = not decision
            if decision and state == ACQ_CMA:
                ctl.eq_kick = KICK_REAL if self.kicks % 2 == 0 else KICK_CPLX
                self.kicks += 1
        ctl.track = int(track)
        ctl.err_mode = error_mode(self.state, cfg.fmt)
        if not self.nv_valid:
            ctl.nv = cfg.nv_default
        return ctl

    def _enter(self, state, seq):
        old = CONTROLS[self.state]
        new = CONTROLS[state]
        if state == ACQ_AGC:
            self.restarts += 1
        self.state = state
        self.count = 0
        self.unlocked = 0
        self.window_left = 0
        self.window_sum = self.window_count = 0
        self.window_closed = False
        self.sep_sums = [0, 0, 0]
        self.sep_count = 0
        self.sep_decisions.clear()
        self.sep_ok = False
        self.kicks = 0
        ctl = self.ctl
        ctl.state = state
        ctl.agc_run, _, ctl.eq_run, ctl.foe_run, ctl.frame_run, ctl.track = new
        ctl.eq_init = int(state == ACQ_CMA)
        if old[0] != new[0] or old[1] != new[1]:
            ctl.smp_pend = 1
            ctl.smp_target = seq_add(seq, self.build.lead_k)
            ctl.agc_run, ctl.ted_run = new[0], new[1]

    # -------------------------------------------------------------------------
    # Separation test
    # -------------------------------------------------------------------------
    def _separation(self, powers):
        for k in range(3):
            self.sep_sums[k] += powers[k]
        self.sep_count += 1
        if self.sep_count < SEP_WINDOW:
            return
        a, b, c = (total >> self.sep_shift for total in self.sep_sums)
        mixed = 32 * (a * b - c) > 7 * a * b
        self.sep_windows.append((self.steps, self.state, a, b, c, mixed))
        self.sep_decisions.append((self.steps + SEP_DECISION, mixed))
        self.sep_sums = [0, 0, 0]
        self.sep_count = 0

    # -------------------------------------------------------------------------
    # Header power estimates and noise variance
    # -------------------------------------------------------------------------
    def _estimate(self, frm, cfg):
        if frm is None or not frm.valid:
            return
        if frm.sf_start:
            # Hand over the newest candidate that is old enough, once
            ready = [k for k, (_, closed) in enumerate(self.candidates) if self.steps - closed >= self.nv_lat]
            if ready:
                self.ctl.nv = self.candidates[ready[-1]][0]
                self.nv_valid = True
                self.candidates = self.candidates[ready[-1] + 1:]
            self.sums = [[0, 0, 0], [0, 0, 0]]
        if self.sums is None:
            return
        for out in range(2):
            header = frm.ksb_mark[out] == MARK_HEADER
            for lane in header.nonzero()[0]:
                known = int(frm.ksb_known[out, lane])
                p_i = 1 - 2 * (known & 1)
                p_q = 1 - 2 * (known >> 1)
                r_i, r_q = int(frm.r[out, lane, 0]), int(frm.r[out, lane, 1])
                self.sums[out][0] += p_i * r_i + p_q * r_q
                self.sums[out][1] += r_i * r_i + r_q * r_q
                self.sums[out][2] += 1
        if self.sums[0][2] >= 64 and self.sums[1][2] >= 64:
            (c0, e0, h0), (c1, e1, h1) = self.sums
            self.sums = None
            if h0 == 64 and h1 == 64:
                nv = (128 * e0 - c0 * c0 + 128 * e1 - c1 * c1 + (1 << 13)) >> 14
                self.candidates.append((max(1, min(65535, nv)), self.steps))
                if cfg.snr_floor:
                    for c, e in ((c0, e0), (c1, e1)):
                        sig = (c * c) >> 5
                        noise = (128 * e - c * c) >> 5
                        if sig * 256 < cfg.snr_floor * noise:
                            self.snr_fail_at.append(self.steps + self.snr_lat)
                            break
