# =============================================================================
# interp.py : bit-true model of dl_interp, Farrow, gearbox, buffer
# =============================================================================

import argparse
import sys
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from .fixed import sat, seq_ge
from .params import SEQ_MOD, build as make_build

ITP_DELAY  = 6
HISTORY    = 5

# Farrow branches C_j[t] over w[p] to w[p+5], scale 2^6
KERNEL_TAPS = 6
KERNEL = (
    (  0,   0,   64,   0,   0,  0),
    ( 11, -48,   -8,  65, -25,  8),
    (-14,  71, -110,  53,   2, -5),
    (  3, -23,   54, -54,  23, -3),
)
SHIFT_NONE = 0
SHIFT_DROP = 1
SHIFT_REPEAT = 2


# =============================================================================
# Farrow interpolator
# =============================================================================
def farrow(window, base, mu, count, lanes):
    """Interpolants of one step.

    window: [pol][LANES+5][rail], base and mu per output lane.
    Returns [pol][ITP_LANES][rail] with lanes from count upwards zero.
    """
    itp_lanes = lanes + 2
    out = np.zeros((2, itp_lanes, 2), dtype=np.int64)
    if count == 0:
        return out
    m = np.arange(count)
    p = np.asarray(base[:count], dtype=np.int64)
    low = np.maximum(0, m - 1)
    high = np.minimum(lanes - 1, m + m // 4 + 2)
    ok = (p >= low) & (p <= high)
    p = np.where(ok, p, 0)
    taps = [window[:, p + t] for t in range(KERNEL_TAPS)]
    b1, b2, b3 = (sum(int(c) * w for c, w in zip(row, taps)) for row in KERNEL[1:])
    centre = taps[2]
    big_m = np.asarray(mu[:count], dtype=np.int64)[None, :, None]
    a2 = (b2 * (1 << 10) + b3 * big_m + (1 << 9)) >> 10
    a1 = (b1 * (1 << 10) + a2 * big_m + (1 << 9)) >> 10
    y = (centre * (1 << 16) + a1 * big_m + (1 << 15)) >> 16
    out[:, :count] = np.where(ok[None, :, None], sat(y, 10), 0)
    return out


@dataclass
class Symbol:
    """One on-time and one midpoint sample per polarization: [pol][2][rail]."""
    data: np.ndarray
    born: int


@dataclass
class Block:
    seq: int
    symbols: list = field(default_factory=list)
    live: int = 1
    slip: int = 0
    slip_syms: int = 0
    shift: int = SHIFT_NONE
    shift_taps: int = 0
    dropped: np.ndarray = None
    smp_cfg: int = 0
    agc_gain: int = 0
    ted_lock: int = 0
    fo_final: int = 0

    def samples(self):
        """[pol][LANES][rail] with symbol j at lanes 2j and 2j+1."""
        stacked = np.stack([s.data for s in self.symbols], axis=1)
        return stacked.reshape(2, -1, 2)


@dataclass
class ShiftRequest:
    target: int
    direction: int
    taps: int


# =============================================================================
# Front: Farrow, itp pipeline and symbol pairing
# =============================================================================
class InterpFront:
    def __init__(self, build):
        self.lanes = build.lanes
        self.history = np.zeros((2, HISTORY, 2), dtype=np.int64)
        self.itp = {}
        self.held = None
        self.step_index = 0

    def step(self, data, fields, agc_gain=0):
        """data: ingress block on in, fields: nco fields of this step.

        Returns (itp presented in this step, symbols paired from it, and the
        agc_gain and lock of the input block that those symbols came from).
        """
        self.step_index += 1
        t = self.step_index
        window = np.concatenate([self.history, data], axis=1)
        self.history = data[:, -HISTORY:].copy()
        values = farrow(window, fields.base, fields.mu, fields.count, self.lanes)
        self.itp[t + ITP_DELAY] = (fields.count, fields.on_time, values, t, agc_gain, fields.lock)

        presented = self.itp.pop(t, (0, 1, np.zeros_like(values), t - ITP_DELAY, 0, 0))
        return presented[:4], self._pair(presented[:4]), presented[4:]

    def _pair(self, presented):
        count, on_time, values, born = presented
        if count == 0:
            return []
        samples = [(values[:, m], born) for m in range(count)]
        if on_time:
            seq = samples
        elif self.held is not None:
            seq = [self.held] + samples
        else:
            seq = samples[1:]
        self.held = None
        pairs = len(seq) // 2
        if len(seq) % 2:
            self.held = seq[-1]
        return [Symbol(np.stack([seq[2 * i][0], seq[2 * i + 1][0]], axis=1), seq[2 * i][1])
                for i in range(pairs)]


# =============================================================================
# Gearbox and elastic buffer
# =============================================================================
class Gearbox:
    def __init__(self, build):
        self.symbols_per_block = build.symbols
        self.capacity = 4 * build.symbols
        self.off = 0
        self.nb = 0
        self.fill = 0
        self.last = None
        self.forming = None
        self.full = deque()
        self.pending_sb = {}
        self.requests = {0: None, 1: None}
        self.flag_step = None
        self.armed = False
        self.rel_seq = 0
        self.rel_valid = False
        self.start_seq = 0
        self.start_cnt = 0
        self.slip_event = 0
        self.shift_done = []
        self.rejected = []

    # -------------------------------------------------------------------------
    # Shift requests
    # -------------------------------------------------------------------------
    def offer(self, port, target, direction, starts_now=0):
        """Examine a new request. Returns True when it is accepted."""
        nb_next = (self.nb + starts_now) % SEQ_MOD
        if direction not in (SHIFT_DROP, SHIFT_REPEAT) or not seq_ge(target, nb_next):
            return False
        other = self.requests[1 - port]
        close = other is not None and abs((other.target - target + 0x8000) % SEQ_MOD - 0x8000) <= 1
        if close and port == 1:
            return False
        if close:
            self.requests[1] = None
            self.rejected.append(1)
        self.requests[port] = ShiftRequest(target, direction, port)
        return True

    # -------------------------------------------------------------------------
    # Write step
    # -------------------------------------------------------------------------
    def write(self, u, release, step, cfg_flag, agc_gain, ted_lock):
        size = self.symbols_per_block
        if cfg_flag:
            self.flag_step = step
            self.armed = True

        need = 0 if self.off == 0 else size - self.off
        count = len(u)
        space = self.capacity - self.fill + release * size
        v = list(u)
        executed = None
        for port in (0, 1):
            request = self.requests[port]
            if request is None:
                continue
            ahead = (request.target - self.nb) % SEQ_MOD
            index = need + ahead * size
            if ahead > 1 or index >= count or index >= space:
                continue
            if request.direction == SHIFT_DROP:
                dropped = v.pop(index)
                executed = (request, dropped.data)
            else:
                repeat = self.last if index == 0 else u[index - 1]
                v.insert(index, Symbol(repeat.data.copy(), repeat.born))
                executed = (request, None)
            self.requests[port] = None
            self.shift_done.append(port)
            break

        if executed is not None:
            request, dropped = executed
            sb = self.pending_sb.setdefault(request.target, {})
            sb["shift"] = request.direction
            sb["shift_taps"] = request.taps
            if dropped is not None:
                sb["dropped"] = dropped

        kept = min(len(v), space)
        lost = len(v) - kept
        starts_before = self.nb
        started = 0
        for k in range(kept):
            if self.off == 0:
                self._start_block(step, agc_gain, ted_lock)
                started += 1
                if self.armed and v[k].born > self.flag_step:
                    self.forming.smp_cfg = 1
                    self.armed = False
            self.forming.symbols.append(v[k])
            self.off += 1
            if self.off == size:
                self.full.append(self.forming)
                self.forming = None
                self.off = 0
        self.fill += kept - release * size
        if kept:
            self.last = v[kept - 1]

        self.slip_event = lost
        if lost:
            mark = (self.nb - 1) % SEQ_MOD if self.off != 0 else self.nb
            if self.off != 0:
                self.forming.slip = 1
                self.forming.slip_syms = min(255, self.forming.slip_syms + lost)
            else:
                sb = self.pending_sb.setdefault(mark, {})
                sb["slip"] = 1
                sb["slip_syms"] = min(255, sb.get("slip_syms", 0) + lost)

        self.start_seq = starts_before
        self.start_cnt = started
        return lost

    def _start_block(self, step, agc_gain, ted_lock):
        block = Block(self.nb, agc_gain=agc_gain, ted_lock=ted_lock)
        for key, value in self.pending_sb.pop(self.nb, {}).items():
            if key == "slip_syms":
                block.slip_syms = min(255, block.slip_syms + value)
            else:
                setattr(block, key, value)
        self.forming = block
        self.nb = (self.nb + 1) % SEQ_MOD

    # -------------------------------------------------------------------------
    # Release side, every cycle
    # -------------------------------------------------------------------------
    def can_release(self):
        return self.fill >= self.symbols_per_block

    def release(self):
        block = self.full.popleft()
        self.rel_seq = block.seq
        self.rel_valid = True
        return block

    def no_write(self, release):
        self.fill -= release * self.symbols_per_block
        self.slip_event = 0


# =============================================================================
# Unit entry point and command line
# =============================================================================
def run_unit(cycles, build):
    """Run the interpolator, gearbox and buffer on per-cycle inputs.

    Each cycle is a dict with "step" (bool), and for a step "data"
    [pol][LANES][rail], "cfg_mark", "agc_gain" and "fields" (NcoFields);
    "requests" lists (port, target, dir) first seen in that cycle.
    Returns one list of events per cycle: ("I", count, on_time, data),
    ("B", block), ("D", port), ("J", port) and ("L", lost).
    """
    front = InterpFront(build)
    gearbox = Gearbox(build)
    pending = []
    pending_source = (0, 0)
    released = None
    answers = []
    events = []
    for cycle in cycles:
        out = [("D", port) if kind == "D" else ("J", port) for kind, port in answers]
        answers = []
        if released is not None:
            out.append(("B", released))
            released = None
        release = int(gearbox.can_release())
        if cycle.get("step"):
            (count, on_time, values, _), symbols, source = front.step(
                cycle["data"], cycle["fields"], cycle.get("agc_gain", 0))
            out.append(("I", count, on_time, values))
            lost = gearbox.write(pending, release, front.step_index, cycle.get("cfg_mark", 0),
                                 *pending_source)
            pending = symbols
            pending_source = source
            if lost:
                out.append(("L", lost))
        else:
            gearbox.no_write(release)
        if release:
            released = gearbox.release()
        for port, target, direction in cycle.get("requests", []):
            if not gearbox.offer(port, target, direction):
                answers.append(("J", port))
        answers += [("D", port) for port in gearbox.shift_done]
        answers += [("J", port) for port in gearbox.rejected]
        gearbox.shift_done = []
        gearbox.rejected = []
        events.append(out)
    return events


def main(argv=None):
    from .params import MU_W, SMP_W
    from .ted import NcoFields
    from .unitio import pack_complex, pack_sb, parse_hex, unpack_complex, unpack_fields

    parser = argparse.ArgumentParser(description="dl_interp unit model")
    parser.add_argument("vectors_in")
    parser.add_argument("vectors_out")
    parser.add_argument("--build", default="reduced", choices=("full", "reduced", "formal"))
    args = parser.parse_args(argv)
    sizes = make_build(args.build)

    cycles = []
    requests = []
    with open(args.vectors_in) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            if tokens[0] == "R":
                requests.append((int(tokens[1]), parse_hex(tokens[2]), int(tokens[3])))
                continue
            cycle = {"requests": requests}
            requests = []
            if tokens[0] == "S":
                data, mark, gain, count, on_time, base, mu, lock = tokens[1:9]
                cycle.update(
                    step=True,
                    data=unpack_complex(parse_hex(data), (2, sizes.lanes), SMP_W),
                    cfg_mark=int(mark), agc_gain=parse_hex(gain),
                    fields=NcoFields(int(count), int(on_time),
                                     unpack_fields(parse_hex(base), (sizes.itp_lanes,), sizes.base_w),
                                     unpack_fields(parse_hex(mu), (sizes.itp_lanes,), MU_W),
                                     parse_hex(lock)))
            cycles.append(cycle)

    with open(args.vectors_out, "w") as handle:
        for index, out in enumerate(run_unit(cycles, sizes)):
            for event in out:
                if event[0] == "I":
                    _, count, on_time, values = event
                    handle.write(f"I {index} {count} {on_time} {pack_complex(values, SMP_W):x}\n")
                elif event[0] == "B":
                    block = event[1]
                    handle.write(f"B {index} {pack_sb(block):x} {pack_complex(block.samples(), SMP_W):x}\n")
                else:
                    handle.write(f"{event[0]} {index} {event[1]}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
