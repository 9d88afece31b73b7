# =============================================================================
# demap.py : bit-true model of dl_demap, packer and output FIFO
# =============================================================================

from collections import deque
from dataclasses import dataclass

import numpy as np

from .foe import MARK_DATA
from .params import LAT_DEMAP, LLR_W, SLOT_W

FIFO_DEPTH = 16

TUSER_START = 1
TUSER_DISC  = 2
TUSER_ABORT = 4

RECIPROCAL = [int(np.floor(2 ** 14 / (64 + f) + 0.5)) for f in range(64)]


def llr(x, nv):
    """5-bit LLR of one component, positive for bit 0, never 0."""
    x = np.asarray(x, dtype=np.int64)
    nv = max(int(nv), 1)
    e = nv.bit_length() - 1
    f = ((nv << (15 - e)) >> 9) & 63
    p = np.abs(x) * RECIPROCAL[f]
    if e == 0:
        u = 2 * p
    elif e == 1:
        u = p
    else:
        u = (p + (1 << (e - 2))) >> (e - 1)
    mag = np.clip(u, 1, 15)
    return np.where(x < 0, -mag, mag)


@dataclass
class PackedBeat:
    slots: list
    tlast: bool
    start: bool
    abort: bool
    disc: bool = False


class Packer:
    """Symbol-domain demapper and packer, one call per step."""

    def __init__(self, build):
        self.symbols = build.symbols
        self.open = False
        self.disc_pending = True
        self.held = []
        self.first_beat = False
        self.pipe = deque()
        self.outputs = deque([] for _ in range(LAT_DEMAP - 1))

    def slot(self, r, lane, nv):
        values = [llr(r[0, lane, 0], nv), llr(r[0, lane, 1], nv), llr(r[1, lane, 0], nv), llr(r[1, lane, 1], nv)]
        word = 0
        for k, value in enumerate(values):
            word |= (int(value) & ((1 << LLR_W) - 1)) << (LLR_W * k)
        return word

    def step(self, frm, track, nv):
        """frm: FrmOut on in this step. Returns the beats offered this step."""
        usable = frm is not None and frm.valid and not frm.abort and bool(track)
        self.pipe.append((frm, usable, nv))
        beats = []
        if len(self.pipe) == 2:
            block, block_usable, block_nv = self.pipe.popleft()
            nxt, nxt_usable, _ = self.pipe[0]
            beats = self._pack(block, block_usable, block_nv, nxt, nxt_usable)
        self.outputs.append(beats)
        return self.outputs.popleft()

    def _emit(self, slots, tlast, abort):
        beat = PackedBeat(slots, tlast, self.first_beat, abort)
        if self.first_beat:
            beat.disc = self.disc_pending
            self.disc_pending = False
        self.first_beat = False
        return beat

    def _pack(self, block, usable, nv, nxt, nxt_usable):
        beats = []
        if not self.open:
            if usable and block.sf_start:
                self.open = True
                self.first_beat = True
                self.held = []
            else:
                return beats
        if not usable:
            beats.append(self._emit(self.held, True, True))
            self.held = []
            self.disc_pending = True
            self.open = False
            return beats

        for lane in range(self.symbols):
            if block.ksb_mark[0, lane] == MARK_DATA:
                self.held.append(self.slot(block.r, lane, nv))
        closing = nxt_usable and nxt.sf_start
        while len(self.held) > self.symbols or (len(self.held) == self.symbols and not closing):
            beats.append(self._emit(self.held[:self.symbols], False, False))
            self.held = self.held[self.symbols:]
        if closing:
            beats.append(self._emit(self.held, True, False))
            self.held = []
            self.open = False
        return beats


def beat_word(slots, symbols):
    data = 0
    for j, word in enumerate(slots):
        data |= word << (SLOT_W * j)
    keep = (1 << len(slots)) - 1
    return data, keep


class OutputFifo:
    """FIFO writer, 16-entry RAM and the port register, every cycle."""

    def __init__(self, build):
        self.symbols = build.symbols
        self.ram = deque()
        self.port = None
        self.sf_open = False
        self.discarding = False
        self.disc_pending = False
        self.accepted = []
        self.drops = 0

    def offer(self, beat, count):
        """Writer action for one packer beat, count beats in the RAM."""
        data, keep = beat_word(beat.slots, self.symbols)
        user = (TUSER_START if beat.start else 0) | (TUSER_DISC if beat.disc else 0) | (TUSER_ABORT if beat.abort else 0)
        room = count < (FIFO_DEPTH if beat.tlast else FIFO_DEPTH - 1)
        if beat.start:
            self.discarding = False
            if room:
                self._write(data, keep, beat.tlast, user)
                self.sf_open = not beat.tlast
            else:
                self.drops += 1
                self.discarding = not beat.tlast
                self.disc_pending = True
            return
        if not self.sf_open or self.discarding:
            if beat.tlast:
                self.discarding = False
            return
        if room:
            self._write(data, keep, beat.tlast, user)
            if beat.tlast:
                self.sf_open = False
        else:
            self.drops += 1
            self.disc_pending = True
            self._write(0, 0, True, TUSER_ABORT)
            self.sf_open = False
            self.discarding = not beat.tlast

    def _write(self, data, keep, tlast, user):
        if self.disc_pending:
            user |= TUSER_DISC
            if user & TUSER_START:
                self.disc_pending = False
        self.ram.append((data, keep, int(tlast), user))

    def abort_open(self):
        """Datapath reset: close a superframe that is open in the FIFO."""
        if self.sf_open:
            self._write(0, 0, True, TUSER_ABORT)
            self.sf_open = False

    def cycle(self, beat, tready):
        """Port handshake, read into the port register and one write."""
        count = len(self.ram)
        if self.port is not None and tready:
            self.accepted.append(self.port)
            self.port = None
        if self.port is None and count:
            self.port = self.ram.popleft()
        if beat is not None:
            self.offer(beat, count)
