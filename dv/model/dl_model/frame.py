# =============================================================================
# frame.py : bit-true model of dl_frame, search, lock and alignment
# =============================================================================

import argparse
import sys
from collections import deque
from dataclasses import dataclass, replace

import numpy as np

from .fixed import sat, seq_ge
from .foe import MARK_HEADER, MARK_PILOT
from .interp import SHIFT_DROP, SHIFT_REPEAT
from .params import HDR_LEN, LAT_FOE, SEQ_MOD
from .qam import level_mask

DS = 5
SLIP_REACH = 127
CONE_MINOR = 16
CONE_MAJOR = 9

SEARCH  = "SEARCH"
VERIFY  = "VERIFY"
PAIR    = "PAIR"
SHIFT   = "SHIFT"
CONFIRM = "CONFIRM"
TRACK   = "TRACK"


def quadrant_code(re, im):
    return (np.asarray(im) < 0).astype(np.int64) * 2 + (np.asarray(re) < 0).astype(np.int64)


def in_cone(re, im):
    """Pilot within 29.4 degrees of its quadrant centre, tested on r."""
    x = np.abs(np.asarray(re, dtype=np.int64))
    y = np.abs(np.asarray(im, dtype=np.int64))
    return CONE_MINOR * np.abs(y - x) < CONE_MAJOR * (x + y)


def quadrant_index(code):
    code = np.asarray(code, dtype=np.int64)
    high = code >> 1
    return 2 * high + (high ^ (code & 1))


def gray(value):
    value = np.asarray(value, dtype=np.int64)
    high = value >> 1
    return high * 2 + (high ^ (value & 1))


_KNOWN_CACHE = {}


def header_codes(bank_bits, sequence):
    return np.array([(bank_bits >> (128 * sequence + 2 * i)) & 3 for i in range(HDR_LEN)], dtype=np.int64)


def header_differentials(bank_bits, sequence):
    key = (bank_bits, sequence)
    if key not in _KNOWN_CACHE:
        if len(_KNOWN_CACHE) > 64:
            _KNOWN_CACHE.clear()
        _KNOWN_CACHE[key] = known_differentials(header_codes(bank_bits, sequence))
    return _KNOWN_CACHE[key]


def known_differentials(codes):
    idx = quadrant_index(codes)
    return gray((idx[1:] - idx[:-1]) % 4)


@dataclass
class BlockFlags:
    valid: bool = False
    sf_start: bool = False
    abort: bool = False
    swap: int = 0
    ref: int = 0
    delay: int = 0


@dataclass
class FrmOut:
    sb: object
    valid: bool
    sf_start: bool
    abort: bool
    r: np.ndarray
    dec: np.ndarray
    ksb_mark: np.ndarray
    ksb_known: np.ndarray


@dataclass
class PilotState:
    primed: bool = False
    turn: int = 0
    flag: object = None
    pend: object = None
    prev: int = 0


@dataclass
class SegmentEntry:
    """A block record of the segment buffer, with its correction tags."""

    block: object
    position: int
    tags: np.ndarray


def rotate_lanes(r, dec, v, mask=1):
    """rotate() with a rotation per symbol."""
    turned = [rotate(r, dec, k, mask) for k in range(4)]
    r_out = np.choose(np.asarray(v)[..., None], [t[0] for t in turned])
    dec_out = np.choose(np.asarray(v), [t[1] for t in turned])
    return r_out, dec_out


def rotate(r, dec, v, mask=1):
    """Multiply by j^-v with saturating negation. A negated rail mirrors its
    level index, which is the index xor the mask L - 1 of the format."""
    re, im = r[..., 0], r[..., 1]
    neg = lambda a: sat(-a, 10)
    i_bit = dec & 7
    q_bit = (dec >> 3) & 7
    if v == 0:
        nre, nim, ni, nq = re, im, i_bit, q_bit
    elif v == 1:
        nre, nim, ni, nq = im, neg(re), q_bit, i_bit ^ mask
    elif v == 2:
        nre, nim, ni, nq = neg(re), neg(im), i_bit ^ mask, q_bit ^ mask
    else:
        nre, nim, ni, nq = neg(im), re, q_bit ^ mask, i_bit
    return np.stack([nre, nim], axis=-1), ni | (nq << 3)


def settled_block(block):
    """Live and derotated by dl_foe after its frequency had settled."""
    sb = block.sb
    return bool(block.live and sb is not None and sb.live and getattr(sb, "fo_final", 0))


class Frame:
    def __init__(self, build, cfg):
        self.build = build
        self.symbols = build.symbols
        s = self.symbols
        self.hb = HDR_LEN // s
        self.wait = -(-16 // s)
        self.shift_lead = build.lead_k + DS + 1
        self.map_lead = DS + LAT_FOE + 8
        self.seg = build.seg_blocks
        self.lat = build.lat_frame
        self.cfg = cfg

        # Search
        self.prev_u = np.zeros((2, 2), dtype=np.int64)
        self.diffs = np.zeros((2, 62), dtype=np.int64)
        self.search_queue = deque()
        self.det_hist = {}

        # Lock controller
        self.state = SEARCH
        self.cand = None
        self.expect = None
        self.b0 = None
        self.swap = 0
        self.offset = 0
        self.ref = 0
        self.ref_sel = 0
        self.delay = 0
        self.n_req = 0
        self.req_dir = SHIFT_DROP
        self.shift_entry = None
        self.last_target = None
        self.confirm_count = 0
        self.x = 0
        self.miss = 0
        self.aligned = False
        self.prev_valid = False
        self.map_state = None
        self.map_target = None
        self.last_eval = 0
        self.flags = {}
        self.sf_valid = False
        self.sf_seq = 0
        self.lock = False
        self.loss_pulse = False
        self.requests_left = 0
        self.request_held = False
        self.request_target = None
        self.cooldown = False
        self.rejected = False
        self.last_length = None
        self.hdr_seen = False
        self.hdr_miss = False

        # Output path
        self.votes = np.zeros((2, 4), dtype=np.int64)
        self.in_run = np.zeros(2, dtype=bool)
        self.candidate = np.zeros(2, dtype=np.int64)
        self.settled = np.zeros(2, dtype=bool)
        self.run_settled = np.zeros(2, dtype=bool)
        self.vote_queue = deque()
        self.rot_queue = deque()
        self.hist = deque(maxlen=self.wait + 1)
        self.outputs = deque([None] * (self.lat - self.seg - 3))

        # Cycle slips
        self.pilots = [PilotState(), PilotState()]
        self.total = np.zeros(2, dtype=np.int64)
        self.written = 0
        self.anchor = np.zeros((2, 2), dtype=np.int64)
        self.released = False

        # Header votes with the final tags, at the alignment stage
        self.step_count = 0
        self.tagged_queue = deque()
        self.tagged_votes = np.zeros((2, 4), dtype=np.int64)
        self.tagged_in_run = np.zeros(2, dtype=bool)
        self.tagged_k = np.zeros(2, dtype=np.int64)
        self.tagged_prev = [None, None]
        self.tagged_fresh_from = [None, None]
        self.cslip = np.zeros(2, dtype=bool)
        self.frame_rot = np.zeros(2, dtype=np.int64)

    # =========================================================================
    # Header search and lock controller, on the dl_foe output
    # =========================================================================
    def search_step(self, foe_out, cfg_of_seq, frame_run, pilot_bank_bits):
        s = self.symbols
        if foe_out is not None and foe_out.sb is not None:
            y = foe_out.data
            seq = foe_out.sb.seq
            sb = foe_out.sb
        else:
            y = np.zeros((2, s, 2), dtype=np.int64)
            seq = None
            sb = None
        # Differential from the product of truncated symbols, turned by 45 degrees
        u = np.asarray(y, dtype=np.int64) >> 4
        ext = np.concatenate([self.prev_u[:, None], u], axis=1)
        self.prev_u = u[:, -1].copy()
        cur, old = ext[:, 1:], ext[:, :-1]
        pr = cur[..., 0] * old[..., 0] + cur[..., 1] * old[..., 1]
        pi = cur[..., 1] * old[..., 0] - cur[..., 0] * old[..., 1]
        g = ((pr + pi) < 0).astype(np.int64) * 2 + ((pr - pi) < 0).astype(np.int64)
        stream = np.concatenate([self.diffs, g], axis=1)
        self.diffs = stream[:, -62:].copy()
        self.search_queue.append((seq, sb, stream, pilot_bank_bits))

        if len(self.search_queue) > DS:
            seq, sb, stream, bank_bits = self.search_queue.popleft()
            if seq is not None:
                self.evaluate(seq, sb, stream, bank_bits, cfg_of_seq(seq), frame_run)

    def detections(self, stream, bank_bits, threshold):
        """det[o][h][l] for the S end positions of a block."""
        s = self.symbols
        det = np.zeros((2, 2, s), dtype=bool)
        windows = np.lib.stride_tricks.sliding_window_view(stream, 63, axis=1)[:, :s]
        for h in range(2):
            known = header_differentials(bank_bits, h)
            diff = windows ^ known[None, None, :]
            metric = 126 - ((diff & 1) + (diff >> 1)).sum(axis=2)
            det[:, h, :] = metric >= threshold
        return det

    def evaluate(self, seq, sb, stream, bank_bits, cfg, frame_run):
        s = self.symbols
        lb = cfg.superframe_len // s
        length = cfg.superframe_len
        det = self.detections(stream, bank_bits, cfg.hdr_thresh)
        for lane in range(s):
            self.det_hist[(seq * s + lane) % (SEQ_MOD * s)] = det[1, :, lane].copy()
        # PAIR looks 16 symbols before the candidate from block B0 + WAIT + 1
        while len(self.det_hist) > (self.wait + 4) * s + 16:
            del self.det_hist[next(iter(self.det_hist))]

        self.last_eval = seq
        state_before = self.state
        self.hdr_seen = self.hdr_miss = False
        self.loss_pulse = False

        def first_det(out):
            for lane in range(s):
                if det[out, 0, lane] or det[out, 1, lane]:
                    return lane, 0 if det[out, 0, lane] else 1
            return None

        length_changed = self.last_length is not None and length != self.last_length
        self.last_length = length
        if not frame_run or length_changed:
            self.state = SEARCH
        elif sb.slip and self.state == TRACK:
            self._enter_shift((s - (sb.slip_syms % s)) % s, seq)
        elif sb.slip and self.state in (VERIFY, PAIR, SHIFT, CONFIRM):
            self.state = SEARCH
        elif self.state == SEARCH:
            found = first_det(0)
            if found is not None:
                self.cand = found
                self.expect = (seq + lb) % SEQ_MOD
                self.state = VERIFY
        elif self.state == VERIFY:
            if seq == self.expect:
                lane, seq0 = self.cand
                if det[0, seq0, lane]:
                    self.b0 = seq
                    self.state = PAIR
                else:
                    found = first_det(0)
                    if found is not None:
                        self.cand = found
                        self.expect = (seq + lb) % SEQ_MOD
                    else:
                        self.state = SEARCH
        elif self.state == PAIR:
            if seq == (self.b0 + self.wait + 1) % SEQ_MOD:
                lane0, seq0 = self.cand
                e0 = self.b0 * s + lane0
                other = 1 - seq0
                found_k = None
                for k in range(-16, 17):
                    flags = self.det_hist.get((e0 + k) % (SEQ_MOD * s))
                    if flags is not None and flags[other]:
                        found_k = k
                        break
                if found_k is None:
                    self.state = SEARCH
                else:
                    self.swap = seq0
                    self.offset = found_k
                    self.ref = 1 if found_k > 0 else 0
                    self.ref_sel = 1 - seq0 if self.ref == 1 else seq0
                    self.delay = abs(found_k)
                    start = (lane0 + max(found_k, 0) + 1) % s
                    self._enter_shift(start, seq)
        elif self.state == SHIFT and self.rejected:
            self.state = SEARCH
        elif self.state == SHIFT:
            done_shifting = self.requests_left == 0 and not self.request_held
            if done_shifting and seq_ge(seq, self.last_target):
                self.state = CONFIRM
                self.confirm_count = 0
        if state_before == CONFIRM and self.state == CONFIRM:
            self.confirm_count += 1
            if det[self.ref, self.ref_sel, s - 1]:
                self.state = TRACK
                self.x = self.hb - 1
                self.miss = 0
                self.hdr_seen = True
                self.map_target = (seq + self.map_lead) % SEQ_MOD
                pos_ref = s * ((self.hb - 1 + self.map_lead) % lb)
                pos = [0, 0]
                pos[self.ref] = pos_ref
                pos[1 - self.ref] = (pos_ref + self.delay) % length
                hdr_sel = [self.swap, 1 - self.swap]
                self.map_state = (True, self.map_target, hdr_sel, pos)
                self.sf_seq = (seq - (self.hb - 1)) % SEQ_MOD
            elif self.confirm_count >= 2 * lb:
                self.state = SEARCH
        elif state_before == TRACK and self.state == TRACK:
            self.x = (self.x + 1) % lb
            if self.x == self.hb - 1:
                if det[self.ref, self.ref_sel, s - 1]:
                    self.hdr_seen = True
                    self.miss = 0
                else:
                    self.hdr_miss = True
                    self.miss += 1
                    if self.miss >= max(1, cfg.miss_limit):
                        self.loss_pulse = True
                        self.state = SEARCH
            if self.state == TRACK and self.x == 0:
                self.sf_seq = seq
                if seq_ge(seq, (self.map_target + self.wait) % SEQ_MOD):
                    self.aligned = True

        if self.state != TRACK:
            self.aligned = False
            if self.map_state is not None:
                self.map_state = (False,) + self.map_state[1:]
        self.lock = self.state == TRACK
        self.sf_valid = self.state == TRACK

        valid = self.state == TRACK and self.aligned
        flags = BlockFlags(valid, valid and self.x == 0, self.prev_valid and not valid,
                           self.swap, self.ref, self.delay)
        self.prev_valid = valid
        self.flags[seq] = flags
        self.flags.pop((seq - 256) % SEQ_MOD, None)

    def _enter_shift(self, start, seq):
        s = self.symbols
        if start <= s // 2:
            self.n_req, self.req_dir = start, SHIFT_DROP
        else:
            self.n_req, self.req_dir = s - start, SHIFT_REPEAT
        self.requests_left = self.n_req
        self.rejected = False
        self.shift_entry = seq
        self.last_target = seq
        self.state = SHIFT

    # -------------------------------------------------------------------------
    # Shift requester, every cycle
    # -------------------------------------------------------------------------
    def request(self):
        """Called after the cycle's step. Returns (target, dir) when a request
        is set in this cycle, so that shift.req is high from the next one."""
        if self.cooldown:
            self.cooldown = False
            return None
        if self.state == SHIFT and self.requests_left > 0 and not self.request_held:
            self.request_held = True
            self.request_target = (self.last_eval + self.shift_lead) % SEQ_MOD
            return self.request_target, self.req_dir
        return None

    def request_done(self):
        self.request_held = False
        self.cooldown = True
        if self.state == SHIFT:
            self.requests_left -= 1
            self.last_target = self.request_target

    def request_rejected(self):
        self.request_held = False
        if self.state == SHIFT:
            self.rejected = True
        self.requests_left = 0

    # =========================================================================
    # Output path, on the dl_cpr output
    # =========================================================================
    def output_step(self, cpr_out, rotator_cfg=None):
        """rotator_cfg(seq) gives the rotator's active configuration for the
        block of seq at the alignment stage, self.cfg by default."""
        # Rotator and alignment for the block moving into stage SEG+4
        self.step_count += 1
        result = None
        if len(self.rot_queue) > self.seg + 2:
            result = self._align(self.rot_queue.popleft(), rotator_cfg)
        self.outputs.append(result)

        # Tagged header votes of the block aligned three steps ago
        while self.tagged_queue and self.tagged_queue[0][0] <= self.step_count:
            self._tagged_vote(*self.tagged_queue.popleft()[1:])

        # Pilot decisions of the block in stage 1
        self.cslip[:] = False
        if self.rot_queue:
            self._decide(self.rot_queue[-1])

        # Votes of the block held in stage 3
        self.vote_queue.append(cpr_out)
        if len(self.vote_queue) > 3:
            block = self.vote_queue.popleft()
            if block is not None and block.live:
                self._vote(block, settled_block(block))
            else:
                self.settled[:] = False
        self.rot_queue.append(SegmentEntry(cpr_out, self.written, None))
        self.written += self.symbols
        return self.outputs.popleft()

    # -------------------------------------------------------------------------
    # Cycle slips at the pilots
    # -------------------------------------------------------------------------
    def _decide(self, entry):
        """Decide the pilots of the block in stage 1 and correct the tags.

        Only a block that the lock controller made valid is decided, because
        dl_foe keeps marking pilots with an old mapping after a slip.
        """
        s = self.symbols
        entry.tags = np.repeat(self.total[:, None], s, axis=1)
        block = entry.block
        flags = None
        if block is not None and block.live and block.sb is not None:
            flags = self.flags.get(block.sb.seq)
        if flags is None or not flags.valid:
            self.pilots = [PilotState(), PilotState()]
            return
        code = quadrant_code(block.r[..., 0], block.r[..., 1])
        quadrant = (quadrant_index(code) - quadrant_index(block.ksb_known)) % 4
        cone = in_cone(block.r[..., 0], block.r[..., 1])
        for out in range(2):
            state = self.pilots[out]
            for lane in range(s):
                position = entry.position + lane
                if block.jump[out, lane]:
                    state.flag = position
                if block.ksb_mark[out, lane] != MARK_PILOT:
                    continue
                q = int(quadrant[out, lane])
                start = None
                if not state.primed and not cone[out, lane]:
                    # A noise error must not set the turn, so wait for a pilot in its cone
                    continue
                elif not state.primed:
                    state.turn = q
                    state.primed = True
                elif q == state.turn:
                    state.pend = None
                elif not cone[out, lane]:
                    # Kept as if no pilot, so a slip seen late still starts at its flag
                    continue
                elif state.flag is not None:
                    start = state.flag
                elif state.pend == q:
                    start = state.prev
                else:
                    state.pend = q
                if start is not None:
                    delta = (q - state.turn) % 4
                    state.turn = q
                    state.pend = None
                    self.total[out] = (self.total[out] + delta) % 4
                    self._correct(out, max(start, position - SLIP_REACH), delta)
                    self.cslip[out ^ self.swap] = True
                state.flag = None
                state.prev = position

    def _correct(self, out, start, delta):
        """Add delta to the tags of out from symbol start on."""
        for entry in self.rot_queue:
            if entry.tags is None:
                continue
            lanes = entry.position + np.arange(self.symbols) >= start
            entry.tags[out, lanes] = (entry.tags[out, lanes] + delta) % 4

    def _vote(self, cpr_out, settled):
        s = self.symbols
        for out in range(2):
            formed = False
            header = cpr_out.ksb_mark[out] == MARK_HEADER
            if header.any():
                if not self.in_run[out]:
                    self.votes[out] = 0
                    self.in_run[out] = True
                    self.run_settled[out] = True
                self.run_settled[out] &= settled
                code = quadrant_code(cpr_out.r[out, :, 0], cpr_out.r[out, :, 1])
                v = (quadrant_index(code) - quadrant_index(cpr_out.ksb_known[out])) % 4
                for vote in v[header]:
                    self.votes[out, vote] = min(self.votes[out, vote] + 1, 127)
                if not header[s - 1]:
                    formed = self._end_run(out)
            elif self.in_run[out]:
                formed = self._end_run(out)

            # Settled flag of the candidate
            if formed:
                self.settled[out] = self.run_settled[out] and settled
            elif not settled:
                self.settled[out] = False

    def _end_run(self, out):
        self.in_run[out] = False
        best = int(np.argmax(self.votes[out]))
        if self.votes[out, best] >= 32:
            self.candidate[out] = best
            return True
        return False

    def _tagged_vote(self, header, turn):
        """Second header votes, counted three steps after the alignment."""
        s = self.symbols
        for out in range(2):
            if header[out].any():
                if not self.tagged_in_run[out]:
                    self.tagged_votes[out] = 0
                    self.tagged_in_run[out] = True
                for vote in turn[out][header[out]]:
                    self.tagged_votes[out, vote] = min(self.tagged_votes[out, vote] + 1, 127)
                if not header[out, s - 1]:
                    self._end_tagged_run(out)
            elif self.tagged_in_run[out]:
                self._end_tagged_run(out)

    def _end_tagged_run(self, out):
        self.tagged_in_run[out] = False
        best = int(np.argmax(self.tagged_votes[out]))
        if self.tagged_votes[out, best] < 32:
            return

        # Fresh only when it repeats the previous majority since the lock,
        # because a slip taken far behind a header is missing from its tags
        agree = self.tagged_prev[out] == best
        self.tagged_k[out] = best
        self.tagged_prev[out] = best
        self.tagged_fresh_from[out] = self.step_count + 1 if agree else None

    def _align(self, entry, rotator_cfg=None):
        s = self.symbols
        cpr_out = entry.block
        if cpr_out is None:
            self.hist.append(None)
            self.released = False
            return None
        flags = self.flags.get(cpr_out.sb.seq) if cpr_out.sb is not None else None
        if flags is None or not cpr_out.live:
            flags = BlockFlags(abort=False)
        self.hist.append(entry)

        # Earlier output delayed by d symbols from its own stream
        r = cpr_out.r.copy()
        dec = cpr_out.dec.copy()
        mark = cpr_out.ksb_mark.copy()
        known = cpr_out.ksb_known.copy()
        tags = entry.tags.copy()
        earlier = 1 - flags.ref
        if flags.delay:
            parts = [h for h in list(self.hist)]
            def series(attr, fill_shape):
                chunks = []
                for h in parts:
                    if h is None:
                        chunks.append(np.zeros(fill_shape, dtype=np.int64))
                    elif attr == "tags":
                        chunks.append(h.tags[earlier])
                    else:
                        chunks.append(getattr(h.block, attr)[earlier])
                return np.concatenate(chunks, axis=0)
            total = len(parts) * s
            index = total - s + np.arange(s) - flags.delay
            r[earlier] = series("r", (s, 2))[index]
            dec[earlier] = series("dec", (s,))[index]
            mark[earlier] = series("ksb_mark", (s,))[index]
            known[earlier] = series("ksb_known", (s,))[index]
            tags[earlier] = series("tags", (s,))[index]

        # Release from a superframe start whose candidates are both settled
        released = flags.valid and (self.released or (flags.sf_start and bool(self.settled.all())))
        sf_start = flags.sf_start and released
        abort = flags.abort and self.released

        # Anchor at every superframe start until a release, and from a fresh
        # tagged header majority at the starts after it
        now = self.step_count
        if flags.sf_start and not self.released:
            self.anchor[:, 0] = self.candidate
            self.anchor[:, 1] = tags[:, 0]
            self.tagged_prev = [None, None]
            self.tagged_fresh_from = [None, None]
        elif flags.sf_start:
            for out in range(2):
                fresh = self.tagged_fresh_from[out]
                if fresh is not None and fresh <= now:
                    self.anchor[out] = (self.tagged_k[out], 0)
                    self.tagged_fresh_from[out] = None
        self.released = released
        if flags.valid:
            code = quadrant_code(r[..., 0], r[..., 1])
            turn = (quadrant_index(code) - quadrant_index(known) - tags) % 4
            self.tagged_queue.append((now + 3, mark == MARK_HEADER, turn))
        rotation = (self.anchor[:, 0, None] + tags - self.anchor[:, 1, None]) % 4
        if flags.sf_start:
            self.frame_rot = rotation[[flags.swap, 1 - flags.swap], 0]
        cfg = self.cfg
        if rotator_cfg is not None:
            cfg = rotator_cfg(cpr_out.sb.seq if cpr_out.live and cpr_out.sb is not None else None)
        mask = level_mask(cfg.fmt)
        for out in range(2):
            r[out], dec[out] = rotate_lanes(r[out], dec[out], rotation[out], mask)

        order = [flags.swap, 1 - flags.swap]
        return FrmOut(cpr_out.sb, released, sf_start, abort,
                      r[order], dec[order], mark[order], known[order])


# =============================================================================
# Unit entry point and command line
# =============================================================================
def run_unit(steps, build, cfg, pilot_bits):
    """One step per cycle. steps: dicts with "search" (foe.FoeOut or None),
    "cpr" (cpr.CprOut or None), "frame_run" and "answer" ("D", "J" or None,
    the shift answer pulsing in that cycle). Returns per step a dict with
    "out" (FrmOut or None), "request" ((target, dir) raised in that cycle),
    "map", "lock", "sf_seq".
    """
    frame = Frame(build, cfg)
    results = []
    for step in steps:
        request = frame.request()
        if step.get("answer") == "D":
            frame.request_done()
        elif step.get("answer") == "J":
            frame.request_rejected()
        frame.search_step(step.get("search"), lambda seq: cfg, step.get("frame_run", 1), pilot_bits)
        out = frame.output_step(step.get("cpr"))
        results.append({"out": out, "request": request, "map": frame.map_state,
                        "lock": frame.lock, "sf_seq": frame.sf_seq})
    return results


def main(argv=None):
    from .config import Config
    from .cpr import CprOut
    from .foe import FoeOut
    from .params import SYM_W, build as make_build
    from .unitio import (pack_complex, pack_dec, pack_ksb, parse_hex, unpack_complex,
                         unpack_fields, unpack_ksb, unpack_sb)

    parser = argparse.ArgumentParser(description="dl_frame unit model")
    parser.add_argument("vectors_in")
    parser.add_argument("vectors_out")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    parser.add_argument("--set", action="append", default=[], metavar="FIELD=VALUE")
    parser.add_argument("--pilot", required=True, help="pilot bank in use, 768-bit hex")
    args = parser.parse_args(argv)
    sizes = make_build(args.build)
    cfg = replace(Config(), **{k: int(v, 0) for k, v in (s.split("=") for s in args.set)})
    s = sizes.symbols

    steps = []
    with open(args.vectors_in) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0] != "S":
                continue
            search_sb = unpack_sb(parse_hex(tokens[1]))
            search = FoeOut(search_sb.seq, search_sb, unpack_complex(parse_hex(tokens[2]), (2, s), SYM_W),
                            None, None, None, True)
            sb = unpack_sb(parse_hex(tokens[3]))
            mark, known = unpack_ksb(parse_hex(tokens[6]), s)
            jump = unpack_fields(parse_hex(tokens[7]), (2, s), 1)
            cpr = CprOut(sb, unpack_complex(parse_hex(tokens[4]), (2, s), SYM_W),
                         unpack_fields(parse_hex(tokens[5]), (2, s), 6), None, jump, mark, known, True)
            answer = tokens[9] if len(tokens) > 9 and tokens[9] in ("D", "J") else None
            steps.append({"search": search, "cpr": cpr, "frame_run": int(tokens[8]), "answer": answer})

    with open(args.vectors_out, "w") as handle:
        for index, result in enumerate(run_unit(steps, sizes, cfg, parse_hex(args.pilot))):
            out = result["out"]
            if result["request"] is not None:
                handle.write(f"Q {index} {result['request'][0]:x} {result['request'][1]}\n")
            if out is None:
                handle.write(f"O {index} -\n")
                continue
            handle.write(f"O {index} {int(out.valid)} {int(out.sf_start)} {int(out.abort)} {out.sb.seq:x} "
                         f"{pack_complex(out.r, SYM_W):x} {pack_dec(out.dec):x} "
                         f"{pack_ksb(out.ksb_mark, out.ksb_known):x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
