# =============================================================================
# config.py : shadow register fields and the configuration set
# =============================================================================

from dataclasses import dataclass

from .fixed import from_unsigned

NUM_ACQ = 7

# -----------------------------------------------------------------------------
# Shadow registers: offset, field, low bit, width, signed, reset
# -----------------------------------------------------------------------------
SHADOW_FIELDS = [
    (0x040, "dc_en",            0,  1, False, 1),
    (0x040, "dc_shift",         4,  4, False, 10),
    (0x040, "iq_en",            8,  1, False, 1),
    (0x040, "iq_freeze",        9,  1, False, 0),
    (0x040, "iq_override",     10,  1, False, 0),
    (0x040, "iq_shift",        12,  4, False, 10),
    (0x040, "agc_freeze",      16,  1, False, 0),
    (0x040, "agc_shift",       20,  4, False, 6),
    (0x044, "iq_gain_x",        0, 10, True,  0),
    (0x044, "iq_gain_y",       16, 10, True,  0),
    (0x048, "iq_phase_x",       0, 10, True,  0),
    (0x048, "iq_phase_y",      16, 10, True,  0),
    (0x04C, "skew",             0,  9, True,  0),
    (0x050, "agc_target",       0, 16, False, 0x1000),
    (0x054, "sps",              0, 16, False, 0x8000),
    (0x058, "ted_kp_shift",     0,  5, False, 8),
    (0x058, "ted_ki_shift",     8,  5, False, 14),
    (0x058, "ted_freeze",      16,  1, False, 0),
    (0x05C, "fmt",              0,  2, False, 0),
    (0x05C, "eq_freeze",        4,  1, False, 0),
    (0x05C, "num_taps",         8,  5, False, 8),
    (0x05C, "num_samp",        16,  6, False, 4),
    (0x05C, "mu_shift",        24,  5, False, 11),
    (0x060, "leak_en",          0,  1, False, 0),
    (0x060, "leak_shift",       8,  5, False, 20),
    (0x064, "err_mode",         0,  2, False, 0),
    (0x064, "err_force",        4,  1, False, 0),
    (0x064, "cma_radius",      16, 12, False, 0x200),
    (0x068, "centroid_en",      0,  1, False, 0),
    (0x068, "centroid_persist", 8,  8, False, 16),
    (0x068, "centroid_thresh", 16, 16, False, 0x1000),
    (0x06C, "sing_en",          0,  1, False, 0),
    (0x06C, "sing_thresh",      8,  8, False, 16),
    (0x070, "foe_kp_shift",     0,  5, False, 10),
    (0x070, "foe_lock_th",      5,  3, False, 3),
    (0x070, "foe_ki_shift",     8,  5, False, 18),
    (0x070, "foe_freeze",      16,  1, False, 0),
    (0x070, "foe_hdr_avg",     20,  3, False, 0),
    (0x070, "foe_lock_len",    28,  3, False, 0),
    (0x074, "cpr_window",       0,  7, False, 32),
    (0x074, "cpr_bps",          8,  1, False, 0),
    (0x078, "pilot_period",     0,  8, False, 64),
    (0x078, "pilot_groups",     8,  8, False, 31),
    (0x078, "miss_limit",      16,  4, False, 4),
    (0x078, "hdr_thresh",      24,  7, False, 108),
    (0x07C, "pilot_bank",       0,  1, False, 0),
    (0x080, "snr_floor",        0, 16, False, 0),
    (0x080, "slip_burst",      16,  8, False, 0),
    (0x080, "ted_lock_thresh", 24,  8, False, 32),
    (0x084, "nv_default",       0, 16, False, 0x0400),
    (0x088, "rde_thresh",       0,  9, False, 32),
    (0x088, "rde_window",      12,  4, False, 8),
    (0x088, "da_bound",        16, 16, False, 2048),
]

ACQ_DWELL_RESET   = (64, 256, 1024, 1024, 0, 256, 0)
ACQ_TIMEOUT_RESET = (4096, 8192, 0, 0, 16384, 0, 0)
ACQ_TIME_BASE     = 0x0A0


def shadow_masks():
    """Defined bits and reset word of every shadow register."""
    masks = {}
    resets = {}
    for offset, _, low, width, _, reset in SHADOW_FIELDS:
        masks[offset] = masks.get(offset, 0) | (((1 << width) - 1) << low)
        resets[offset] = resets.get(offset, 0) | ((reset & ((1 << width) - 1)) << low)
    for state in range(NUM_ACQ):
        offset = ACQ_TIME_BASE + 4 * state
        masks[offset] = 0xFFFFFFFF
        resets[offset] = ACQ_DWELL_RESET[state] | (ACQ_TIMEOUT_RESET[state] << 16)
    return masks, resets


SHADOW_MASKS, SHADOW_RESETS = shadow_masks()


@dataclass(frozen=True)
class Config:
    dc_en: int = 1
    dc_shift: int = 10
    iq_en: int = 1
    iq_freeze: int = 0
    iq_override: int = 0
    iq_shift: int = 10
    iq_gain_x: int = 0
    iq_gain_y: int = 0
    iq_phase_x: int = 0
    iq_phase_y: int = 0
    skew: int = 0
    agc_freeze: int = 0
    agc_target: int = 0x1000
    agc_shift: int = 6
    sps: int = 0x8000
    ted_kp_shift: int = 8
    ted_ki_shift: int = 14
    ted_freeze: int = 0
    fmt: int = 0
    num_taps: int = 8
    num_samp: int = 4
    mu_shift: int = 11
    leak_en: int = 0
    leak_shift: int = 20
    eq_freeze: int = 0
    err_force: int = 0
    err_mode: int = 0
    cma_radius: int = 0x200
    centroid_en: int = 0
    centroid_thresh: int = 0x1000
    centroid_persist: int = 16
    sing_en: int = 0
    sing_thresh: int = 16
    foe_kp_shift: int = 10
    foe_ki_shift: int = 18
    foe_freeze: int = 0
    foe_hdr_avg: int = 0
    foe_lock_len: int = 0
    foe_lock_th: int = 3
    cpr_window: int = 32
    cpr_bps: int = 0
    pilot_period: int = 64
    pilot_groups: int = 31
    miss_limit: int = 4
    hdr_thresh: int = 108
    pilot_bank: int = 0
    snr_floor: int = 0
    slip_burst: int = 0
    ted_lock_thresh: int = 32
    nv_default: int = 0x0400
    rde_thresh: int = 32
    rde_window: int = 8
    da_bound: int = 2048
    dwell: tuple = ACQ_DWELL_RESET
    timeout: tuple = ACQ_TIMEOUT_RESET

    @property
    def iq_gain(self):
        return (self.iq_gain_x, self.iq_gain_y)

    @property
    def iq_phase(self):
        return (self.iq_phase_x, self.iq_phase_y)

    @property
    def superframe_len(self):
        return 64 + self.pilot_groups * self.pilot_period


def config_from_words(words):
    values = {}
    for offset, name, low, width, signed, _ in SHADOW_FIELDS:
        raw = (words[offset] >> low) & ((1 << width) - 1)
        values[name] = from_unsigned(raw, width) if signed else raw
    times = [words[ACQ_TIME_BASE + 4 * s] for s in range(NUM_ACQ)]
    values["dwell"] = tuple(t & 0xFFFF for t in times)
    values["timeout"] = tuple(t >> 16 for t in times)
    return Config(**values)


def reset_config():
    return config_from_words(SHADOW_RESETS)
