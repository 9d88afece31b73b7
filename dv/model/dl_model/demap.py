# =============================================================================
# demap.py : bit-true model of dl_demap, packer and output FIFO
# =============================================================================

from collections import deque
from dataclasses import dataclass

import numpy as np

from .foe import MARK_DATA
from .params import LAT_DEMAP, LLR_W, SLOT_W
from .qam import FMT_16QAM, FMT_64QAM, FMT_QPSK, grid, grid_format, level_index, level_value

FIFO_DEPTH = 16

TUSER_START = 1
TUSER_DISC  = 2
TUSER_ABORT = 4

# Numerator round(512*G)*2^(s - 2) and shift s of the scaled reciprocal
LLR_NUMERATOR = {FMT_QPSK: 16384, FMT_16QAM: 29309, FMT_64QAM: 28602}
LLR_SHIFT     = {FMT_QPSK: 0, FMT_16QAM: 2, FMT_64QAM: 3}

RECIPROCAL = {fmt: [int(np.floor(numerator / (64 + f) + 0.5)) for f in range(64)]
              for fmt, numerator in LLR_NUMERATOR.items()}

# Bits per rail
RAIL_BITS = {FMT_QPSK: 1, FMT_16QAM: 2, FMT_64QAM: 3}


# -----------------------------------------------------------------------------
# Labels and magnitudes
# -----------------------------------------------------------------------------
def rail_labels(fmt):
    """Label of each level index, the carrier Gray code with its top bit inverted."""
    levels, _ = grid(fmt)
    return np.array([(i ^ (i >> 1)) ^ (levels // 2) for i in range(levels)], dtype=np.int64)


def magnitude(a, fmt, bit):
    """t of bit b0, b1 or b2 of a rail, with its breaks at the positive thresholds."""
    a = np.asarray(a, dtype=np.int64)
    fmt = grid_format(fmt)
    if fmt == FMT_QPSK:
        return a
    if fmt == FMT_16QAM:
        if bit == 0:
            return np.where(a < 115, a, 2 * a - 115)
        return np.abs(a - 115)
    if bit == 0:
        return np.select([a < 56, a < 112, a < 168], [a, 2 * a - 56, 3 * a - 168], 4 * a - 336)
    if bit == 1:
        return np.select([a < 56, a < 168], [168 - 2 * a, np.abs(a - 112)], 2 * a - 280)
    return np.abs(np.abs(a - 112) - 56)


def distance_gap(x, fmt, bit):
    """D1 - D0 over the integer levels, for the model's own checks."""
    levels, _ = grid(fmt)
    x = np.asarray(x, dtype=np.int64)[..., None]
    points = level_value(np.arange(levels), fmt)
    ones = (rail_labels(fmt) >> (RAIL_BITS[grid_format(fmt)] - 1 - bit)) & 1 == 1
    squared = (x - points) ** 2
    return squared[..., ones].min(axis=-1) - squared[..., ~ones].min(axis=-1)


# -----------------------------------------------------------------------------
# LLRs
# -----------------------------------------------------------------------------
def scale(t, nv, fmt):
    """2*t*RS(f)/2^E, close to 4*G*t/nv, clipped to 1 .. 15."""
    fmt = grid_format(fmt)
    nv = max(int(nv), 1)
    e = nv.bit_length() - 1
    f = ((nv << (15 - e)) >> 9) & 63
    total = e + LLR_SHIFT[fmt]
    p = np.asarray(t, dtype=np.int64) * RECIPROCAL[fmt][f]
    if total == 0:
        u = 2 * p
    elif total == 1:
        u = p
    else:
        u = (p + (1 << (total - 2))) >> (total - 1)
    return np.clip(u, 1, 15)


def rail_llrs(x, nv, fmt):
    """LLRs b0 .. b2 of rail values x, last axis, positive for bit 0."""
    fmt = grid_format(fmt)
    bits = RAIL_BITS[fmt]
    x = np.asarray(x, dtype=np.int64)
    a = np.abs(x)
    label = rail_labels(fmt)[level_index(x, fmt)]
    values = []
    for bit in range(bits):
        t = magnitude(a, fmt, bit)
        decided = (label >> (bits - 1 - bit)) & 1
        value = np.where(decided == 1, -scale(t, nv, fmt), scale(t, nv, fmt))

        # The sign comes from the decision, so it is held against the distances
        gap = distance_gap(x, fmt, bit)
        assert not np.any((gap > 0) & (value < 0)) and not np.any((gap < 0) & (value > 0)), \
            "LLR sign against the hard decision"
        values.append(value)
    return np.stack(values, axis=-1)


def llr(x, nv):
    """5-bit QPSK LLR of one component, positive for bit 0, never 0."""
    return rail_llrs(x, nv, FMT_QPSK)[..., 0]


def symbol_llrs(r, nv, fmt):
    """c[0 .. m-1] of symbols r[..., rail]: the I bits, then the Q bits."""
    values = rail_llrs(r, nv, fmt)
    return values.reshape(values.shape[:-2] + (-1,))


def slot_word(x_llrs, y_llrs):
    word = 0
    for k, value in enumerate(list(x_llrs) + list(y_llrs)):
        word |= (int(value) & ((1 << LLR_W) - 1)) << (LLR_W * k)
    return word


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

    def step(self, frm, track, nv, fmt=FMT_QPSK):
        """frm: FrmOut on in this step, fmt of its block. Returns the beats offered this step."""
        usable = frm is not None and frm.valid and not frm.abort and bool(track)
        self.pipe.append((frm, usable, nv, fmt))
        beats = []
        if len(self.pipe) == 2:
            block, block_usable, block_nv, block_fmt = self.pipe.popleft()
            nxt, nxt_usable, _, _ = self.pipe[0]
            beats = self._pack(block, block_usable, block_nv, block_fmt, nxt, nxt_usable)
        self.outputs.append(beats)
        return self.outputs.popleft()

    def _emit(self, slots, tlast, abort):
        beat = PackedBeat(slots, tlast, self.first_beat, abort)
        if self.first_beat:
            beat.disc = self.disc_pending
            self.disc_pending = False
        self.first_beat = False
        return beat

    def _pack(self, block, usable, nv, fmt, nxt, nxt_usable):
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

        values = symbol_llrs(block.r, nv, fmt)
        for lane in range(self.symbols):
            if block.ksb_mark[0, lane] == MARK_DATA:
                self.held.append(slot_word(values[0, lane], values[1, lane]))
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
