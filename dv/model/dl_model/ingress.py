# =============================================================================
# ingress.py : bit-true model of dl_ingress
# =============================================================================

from collections import deque
from dataclasses import dataclass
import math

import numpy as np

from .fixed import sat, seq_ge, seq_in
from .params import HDR_LEN, LAT_INGRESS, SEQ_MOD

DC_LOOP_DELAY  = 24
DC_GEAR_AT     = 22
DC_GEAR_SPAN   = 9
DC_GROW_CLEAR  = 10
DC_GROW_LAST   = 15
DC_CLEAR_SPAN  = 64
IQ_LOOP_DELAY  = 23
ZONE_WRITES    = (22, 23)
AGC_LOOP_DELAY = 9
SETTLE_DELAY   = 18
V_HISTORY      = 8
U_HISTORY      = 7
LEAD_DELAY     = 3
GAIN_UNITY     = 1 << 20
GAIN_MAX       = (1 << 24) - 1


# =============================================================================
# Fractional-delay table
# =============================================================================
def skew_table():
    table = np.zeros((16, 8), dtype=np.int64)
    for frac in range(16):
        t = np.arange(8) - 3 - frac / 16.0
        g = np.sinc(t) * np.cos(math.pi * t / 8) ** 2
        table[frac] = np.floor(1024 * g / np.sum(g) + 0.5).astype(np.int64)
    return table


SKEW_TABLE = skew_table()


def unpack_block(tdata, lanes):
    """Input word to int64 [pol][lane][rail], rail 0 is I."""
    raw = np.frombuffer(int(tdata).to_bytes(4 * lanes, "little"), dtype=np.int8)
    return raw.astype(np.int64).reshape(lanes, 2, 2).transpose(1, 0, 2).copy()


# =============================================================================
# Superframe zones of the DC and IQ estimates
# =============================================================================
class SuperframeZones:
    """Lattice of superframe starts in gearbox block numbers, from the lock."""

    def __init__(self, build):
        symbols = build.symbols
        self.symbol_bits = symbols.bit_length() - 1
        self.header = HDR_LEN // symbols
        self.lead = -(-12 // symbols)
        self.trail = -(-4 // symbols)
        self.lead_k = build.lead_k
        self.clear_blocks = DC_CLEAR_SPAN // build.lanes
        self.valid_prev = False
        self.search = None
        self.start = None
        self.started = False
        self.distance = 0
        self.step_distance = None
        self.first_lattice = False
        self.first_clear = False

    def blocks(self, cfg):
        return (HDR_LEN + cfg.pilot_groups * cfg.pilot_period) >> self.symbol_bits

    def cycle(self, sf_valid, sf_seq, cfg):
        """Lock edge and start search, every cycle after the sample step."""
        if sf_valid and not self.valid_prev:
            self.search = (sf_seq, sf_seq)
            self.start = None
        elif self.search is not None:
            anchor, target = self.search
            if seq_ge(target, (anchor + self.header - 1 + self.lead_k) % SEQ_MOD):
                self.start = target
                self.search = None
            else:
                self.search = (anchor, (target + self.blocks(cfg)) % SEQ_MOD)
        self.valid_prev = bool(sf_valid)

    def flag(self, first, count, cfg):
        """k of a sample step, from the blocks its write report names."""
        self.first_lattice = False
        self.first_clear = False
        if self.start is not None and seq_in(first, count, self.start):
            distance = (self.start - first) % SEQ_MOD
            self.first_lattice = not self.started
            self.started = True
            self.start = None
        elif self.started:
            distance = self.distance
        else:
            distance = None
        self.step_distance = distance
        if distance is None:
            return False
        length = self.blocks(cfg)
        bound = self.lead + self.header + self.trail + 2
        self.first_clear = self.first_lattice and bound < length < bound + self.clear_blocks
        if length <= bound:
            return False
        return distance <= self.lead + 1 or distance + self.header + self.trail >= length

    def end_step(self, count, cfg):
        """D at the end of the step, with the length after any load."""
        distance = self.step_distance
        if distance is None:
            return
        if distance >= count:
            self.distance = distance - count
        else:
            self.distance = (distance - count + self.blocks(cfg)) % SEQ_MOD


@dataclass
class IngressOut:
    data: np.ndarray
    cfg_mark: bool
    agc_gain: int


class Ingress:
    """Block n in, block n out. The caller adds the LAT_INGRESS delay."""

    latency = LAT_INGRESS

    def __init__(self, lanes, build=None):
        self.lanes = lanes
        self.zones = SuperframeZones(build) if build is not None else None
        self.zone_flags = {}
        self.dc = np.zeros((2, 2), dtype=np.int64)
        self.dc_updates = deque()
        self.dc_grow = DC_GROW_LAST
        self.dc_count = 0
        self.gear_steps = {}
        self.lane_bits = lanes.bit_length() - 1
        self.dc_grow_first = DC_GEAR_SPAN - self.lane_bits
        self.acc_gain = np.zeros(2, dtype=np.int64)
        self.acc_phase = np.zeros(2, dtype=np.int64)
        self.iq_updates = deque()
        self.v_hist = [np.zeros((V_HISTORY, 2), dtype=np.int64) for _ in range(2)]
        self.u_hist = [np.zeros((U_HISTORY, 2), dtype=np.int64) for _ in range(2)]
        self.gain_acc = GAIN_UNITY
        self.agc_updates = deque()
        self.settle = 0
        self.power_filter = 0
        self.settle_shift = 3 + int(math.log2(64 // lanes))
        self.settle_updates = deque()
        self.blocks = 0

    # -------------------------------------------------------------------------
    # One block
    # -------------------------------------------------------------------------
    def process(self, raw, cfg, agc_run, cfg_mark=False, zone=False):
        """zone is k of this step, which is step s(n) = n + 1 for block n."""
        lanes = self.lanes
        x = raw
        step = self.blocks + 1
        self.zone_flags[step] = bool(zone)
        self.zone_flags.pop(step - 2 * IQ_LOOP_DELAY, None)
        if self.zones is not None and self.zones.first_lattice:
            self.gear_steps[step] = self.zones.first_clear

        # DC removal with the estimate holding the updates of the blocks up to
        # n-24 that lay in no zone
        while self.dc_updates and self.dc_updates[0][0] <= self.blocks - DC_LOOP_DELAY:
            self._update_dc(*self.dc_updates.popleft())
        if cfg.dc_en:
            y = (65536 * x - self.dc[:, None, :] + 8192) >> 14
        else:
            y = 4 * x
        self.dc_updates.append((self.blocks, np.sum(x, axis=1), cfg.dc_shift))

        # IQ correction with estimates holding updates up to block n-23. A
        # blind update holds when a write of its block lay in a zone.
        while self.iq_updates and self.iq_updates[0][0] <= self.blocks - IQ_LOOP_DELAY:
            block, update = self.iq_updates.popleft()
            if update[0] == "set" or not self.zoned(block):
                self._apply_iq(update)
        i_rail = y[:, :, 0]
        q_rail = y[:, :, 1]
        if not cfg.iq_en:
            phi = np.zeros((2, lanes), dtype=np.int64)
            gamma = np.zeros((2, lanes), dtype=np.int64)
        elif cfg.iq_override:
            phi = np.repeat(np.array(cfg.iq_phase, dtype=np.int64)[:, None], lanes, axis=1)
            gamma = np.repeat(np.array(cfg.iq_gain, dtype=np.int64)[:, None], lanes, axis=1)
        else:
            phi = np.repeat((self.acc_phase >> 14)[:, None], lanes, axis=1)
            gamma = np.repeat((self.acc_gain >> 14)[:, None], lanes, axis=1)
        q1 = sat(q_rail - ((phi * i_rail + 256) >> 9), 11)
        q2 = sat(((512 + gamma) * q1 + 256) >> 9, 11)

        if cfg.iq_en and cfg.iq_override:
            update = ("set", np.array(cfg.iq_gain) << 14, np.array(cfg.iq_phase) << 14)
        elif cfg.iq_en and not cfg.iq_freeze:
            r = cfg.iq_shift + self.lane_bits
            e_gain = np.sum(i_rail * i_rail - q2 * q2, axis=1)
            e_phase = np.sum(i_rail * q2, axis=1)
            update = ("add", (e_gain * 256) >> r, (e_phase * 256) >> r)
        else:
            update = None
        if update is not None:
            self.iq_updates.append((self.blocks, update))

        # Skew: integer shift, then fractional delay on the lagging side
        skew = int(np.clip(cfg.skew, -128, 128))
        amount = abs(skew)
        lagging = 1 if skew >= 0 else 0
        w = np.zeros((2, lanes, 2), dtype=np.int64)
        for pol in range(2):
            v = np.stack([i_rail[pol], q2[pol]], axis=-1)
            v_ext = np.concatenate([self.v_hist[pol], v])
            q = amount >> 4 if pol == lagging else 0
            u = v_ext[V_HISTORY - q:V_HISTORY - q + lanes]
            u_ext = np.concatenate([self.u_hist[pol], u])
            if pol == lagging:
                taps = SKEW_TABLE[amount & 15]
                acc = np.zeros((lanes, 2), dtype=np.int64)
                for k in range(8):
                    acc += taps[k] * u_ext[U_HISTORY - k:U_HISTORY - k + lanes]
                w[pol] = sat((acc + 512) >> 10, 11)
            else:
                w[pol] = u_ext[U_HISTORY - LEAD_DELAY:U_HISTORY - LEAD_DELAY + lanes]
            self.v_hist[pol] = v_ext[-V_HISTORY:]
            self.u_hist[pol] = u_ext[-U_HISTORY:]

        # AGC with the gain holding updates up to block n-9
        while self.agc_updates and self.agc_updates[0][0] <= self.blocks - AGC_LOOP_DELAY:
            self.gain_acc = int(np.clip(self.gain_acc + self.agc_updates.popleft()[1], 0, GAIN_MAX))
        gain = self.gain_acc >> 12
        out = sat((w * gain + 128) >> 8, 10)

        power = int(np.sum(out * out)) >> int(math.log2(2 * lanes))
        error = cfg.agc_target - power
        if agc_run and not cfg.agc_freeze:
            self.agc_updates.append((self.blocks, (error * 64) >> cfg.agc_shift))
        self.settle_updates.append((self.blocks + 1 + SETTLE_DELAY, power, cfg.agc_target))

        self.blocks += 1
        self.settle_step()
        return IngressOut(out, cfg_mark, gain)

    def _update_dc(self, block, total, shift):
        """Step s(n)+24 of block n: gear or clear first, then the update."""
        gear_step = block + 1 + DC_GEAR_AT
        if gear_step in self.gear_steps:
            if self.gear_steps.pop(gear_step):
                self.dc = np.zeros((2, 2), dtype=np.int64)
                self.dc_grow = DC_GROW_CLEAR
            else:
                self.dc_grow = self.dc_grow_first
            self.dc_count = 0
        if self.zoned(block):
            return
        leak = min(self.dc_grow, shift)
        self.dc = self.dc - (self.dc >> leak) + ((65536 * total) >> (leak + self.lane_bits))
        if self.dc_grow < DC_GROW_LAST:
            self.dc_count += 1
            if self.dc_count == 1 << self.dc_grow:
                self.dc_grow += 1
                self.dc_count = 0

    def zoned(self, block):
        """z of a block, from the write reports of steps s(n)+22 and s(n)+23."""
        return any(self.zone_flags.get(block + 1 + k, False) for k in ZONE_WRITES)

    def _apply_iq(self, update):
        kind, gain, phase = update
        if kind == "set":
            self.acc_gain = np.asarray(gain, dtype=np.int64).copy()
            self.acc_phase = np.asarray(phase, dtype=np.int64).copy()
        else:
            self.acc_gain = sat(self.acc_gain + gain, 24)
            self.acc_phase = sat(self.acc_phase + phase, 24)

    def settle_step(self):
        """Settled filter and counter of the blocks due in this step."""
        while self.settle_updates and self.settle_updates[0][0] <= self.blocks:
            _, power, target = self.settle_updates.popleft()
            self.power_filter += (power - self.power_filter) >> self.settle_shift
            if abs(self.power_filter - target) <= target >> 3:
                self.settle = min(self.settle + 1, 16)
            else:
                self.settle = 0

    @property
    def agc_settled(self):
        return self.settle == 16

    @property
    def stat_gain(self):
        return self.gain_acc >> 12
