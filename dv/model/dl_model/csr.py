# =============================================================================
# csr.py : bit-true model of dl_csr writes, commit and named blocks
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .config import SHADOW_MASKS, SHADOW_RESETS, config_from_words
from .fixed import from_unsigned, seq_add, seq_ge
from .params import SEQ_MOD

CTRL        = 0x008
ERR_STATUS  = 0x018
IRQ_MASK    = 0x01C
TAP_CTRL    = 0x200
SNAP_TARGET = 0x208
LOAD_TARGET = 0x20C
SNAP_TAP    = 0x400
LOAD_TAP    = 0x600
PILOT       = 0x800

RO_REGS = {0x000, 0x004, 0x00C, 0x010, 0x014, 0x020, 0x100, 0x104, 0x108, 0x10C, 0x110,
           0x114, 0x120, 0x124, 0x128, 0x12C, 0x130, 0x134, 0x138, 0x13C, 0x140, 0x210, 0x214}


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


@dataclass
class TapRequest:
    pending: bool = False
    target: int = 0


class Csr:
    def __init__(self, build):
        self.build = build
        self.words = dict(SHADOW_RESETS)
        self.cfg = config_from_words(self.words)
        self.pend = False
        self.smp_pend = False
        self.target = 0
        self.commit_wait = False
        self.commit_seq = 0
        self.dp_reset_bit = False
        self.dp_reset = False
        self.dp_reset_fall = False
        self.irq_mask = 0
        self.tap_ctrl = 0
        self.snap_target_reg = 0
        self.load_target_reg = 0
        self.snap = TapRequest()
        self.load = TapRequest()
        self.load_words = [0] * (4 * build.max_taps)
        self.pilot = [0, 0]
        self.search_t = None
        self.search_prev = None
        self.search_lb = None
        self.errors = 0

    # -------------------------------------------------------------------------
    # Views
    # -------------------------------------------------------------------------
    def shadow_config(self):
        return config_from_words(self.words)

    def load_taps(self):
        taps = np.zeros((2, 2, self.build.max_taps, 2), dtype=np.int64)
        for k, word in enumerate(self.load_words):
            filt, m = divmod(k, self.build.max_taps)
            taps[filt >> 1, filt & 1, m, 0] = from_unsigned(word & 0x3FF, 10)
            taps[filt >> 1, filt & 1, m, 1] = from_unsigned((word >> 16) & 0x3FF, 10)
        return taps

    def superframe_blocks(self):
        return self.cfg.superframe_len >> (self.build.symbols.bit_length() - 1)

    def mapped(self, addr):
        if addr in RO_REGS or addr in SHADOW_MASKS:
            return True
        if addr in (CTRL, ERR_STATUS, IRQ_MASK, TAP_CTRL, SNAP_TARGET, LOAD_TARGET):
            return True
        taps = 4 * self.build.max_taps
        if SNAP_TAP <= addr < SNAP_TAP + 4 * taps or LOAD_TAP <= addr < LOAD_TAP + 4 * taps:
            return True
        if PILOT <= addr < PILOT + 0x100:
            return (addr - PILOT) % 0x80 < 4 * 24
        return False

    def idle_bank_writable(self, foe_bank):
        return foe_bank == self.cfg.pilot_bank and not self.pend

    # -------------------------------------------------------------------------
    # Target search for superframe-aligned commits, every cycle
    # -------------------------------------------------------------------------
    def search_cycle(self, sf_valid, sf_seq, rel):
        lb = self.superframe_blocks()
        b = seq_add(rel, self.build.lead_k)
        settled = False
        if sf_valid and self.search_t is not None:
            t = self.search_t
            settled = seq_ge(t, b) and not seq_ge((t - lb) % SEQ_MOD, b)
        restart = sf_valid and (
            self.search_t is None or lb != self.search_lb
            or (sf_seq != self.search_prev and sf_seq != seq_add(self.search_prev, self.search_lb)))
        result = (settled and not restart, self.search_t)
        if not sf_valid:
            self.search_t = None
        elif restart:
            self.search_t = sf_seq
            settled = False
        elif not seq_ge(self.search_t, b):
            self.search_t = seq_add(self.search_t, lb)
        elif seq_ge((self.search_t - lb) % SEQ_MOD, b):
            self.search_t = (self.search_t - lb) % SEQ_MOD
        self.search_prev = sf_seq if sf_valid else None
        self.search_lb = lb
        return result

    # -------------------------------------------------------------------------
    # One APB write in its access phase
    # -------------------------------------------------------------------------
    def write(self, addr, data, strb, env):
        """One write whose access phase ends in this cycle, applied at the
        end of the cycle. Returns True on PSLVERR."""
        if addr & 3 or not self.mapped(addr) or addr in RO_REGS:
            self.errors += 1
            return True
        if SNAP_TAP <= addr < SNAP_TAP + 0x200:
            self.errors += 1
            return True
        mask = strobe_mask(strb)

        if addr in SHADOW_MASKS:
            if self.commit_wait:
                self.errors += 1
                return True
            keep = SHADOW_MASKS[addr] & mask
            self.words[addr] = (self.words[addr] & ~keep) | (data & keep)
            return False

        if addr == CTRL:
            commit = bool(data & 1 and strb & 1)
            new_reset = bool(data & 2) if strb & 1 else self.dp_reset_bit
            absorbed = self.dp_reset_bit or new_reset
            if commit and not absorbed and (self.pend or self.smp_pend or self.commit_wait):
                self.errors += 1
                return True
            self.dp_reset_bit = new_reset
            if commit and not absorbed:
                self.commit_wait = True
                self.commit_rel = env["rel"]
            return False

        if addr == TAP_CTRL:
            snap = bool(data & 1 and strb & 1)
            load = bool(data & 2 and strb & 1)
            snap_at = bool(data >> 8 & 1) if strb & 2 else bool(self.tap_ctrl >> 8 & 1)
            load_at = bool(data >> 9 & 1) if strb & 2 else bool(self.tap_ctrl >> 9 & 1)
            rel = env["rel"]
            snap_target = self.snap_target_reg if snap_at else seq_add(rel, self.build.lead_k)
            load_target = self.load_target_reg if load_at else seq_add(rel, self.build.lead_k)
            if (snap and self.snap.pending) or (load and self.load.pending):
                self.errors += 1
                return True
            if (snap and load and snap_target == load_target) or \
               (snap and self.load.pending and snap_target == self.load.target) or \
               (load and self.snap.pending and load_target == self.snap.target):
                self.errors += 1
                return True
            if strb & 2:
                self.tap_ctrl = (self.tap_ctrl & ~0x300) | (data & 0x300)
            if snap:
                self.snap = TapRequest(True, snap_target)
            if load:
                self.load = TapRequest(True, load_target)
            return False

        if addr == SNAP_TARGET:
            self.snap_target_reg = (self.snap_target_reg & ~(mask & 0xFFFF)) | (data & mask & 0xFFFF)
            return False
        if addr == LOAD_TARGET:
            self.load_target_reg = (self.load_target_reg & ~(mask & 0xFFFF)) | (data & mask & 0xFFFF)
            return False
        if LOAD_TAP <= addr < LOAD_TAP + 0x200:
            if self.load.pending:
                self.errors += 1
                return True
            k = (addr - LOAD_TAP) >> 2
            keep = 0x03FF03FF & mask
            self.load_words[k] = (self.load_words[k] & ~keep) | (data & keep)
            return False
        if PILOT <= addr < PILOT + 0x100:
            bank = (addr - PILOT) >> 7
            word = ((addr - PILOT) & 0x7F) >> 2
            if bank == self.cfg.pilot_bank or not self.idle_bank_writable(env["foe_bank"]):
                self.errors += 1
                return True
            bits = self.pilot[bank]
            field = mask << (32 * word)
            self.pilot[bank] = (bits & ~field) | ((data << (32 * word)) & field)
            return False
        if addr == IRQ_MASK:
            self.irq_mask = (self.irq_mask & ~mask) | (data & mask)
        return False

    # -------------------------------------------------------------------------
    # End of cycle: commit application and datapath reset
    # -------------------------------------------------------------------------
    def end_cycle(self, env):
        """env: sf_valid, sf_seq, rel of this cycle, demap and form events."""
        settled, t = self.search_cycle(env["sf_valid"], env["sf_seq"], env["rel"])

        # Pend flags clear on their events
        if self.pend and env["demap_hit"] == self.target:
            self.pend = False
        if self.smp_pend and env["smp_hit"]:
            self.smp_pend = False

        if self.commit_wait:
            if not env["sf_valid"]:
                self._commit(seq_add(self.commit_rel, self.build.lead_k))
            elif settled:
                self._commit(t)

        was_reset = self.dp_reset
        self.dp_reset_fall = was_reset and not self.dp_reset_bit
        self.dp_reset = self.dp_reset_bit
        if self.dp_reset or self.dp_reset_fall:
            self.cfg = self.shadow_config()
            self.pend = self.smp_pend = self.commit_wait = False
            if self.dp_reset:
                self.snap.pending = False
                self.load.pending = False

    def _commit(self, target):
        self.cfg = self.shadow_config()
        self.target = target
        self.commit_seq = target
        self.pend = True
        self.smp_pend = True
        self.commit_wait = False
