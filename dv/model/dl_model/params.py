# =============================================================================
# params.py : build sizes, word lengths and latencies
# =============================================================================

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Word lengths
# -----------------------------------------------------------------------------
IN_W      = 8
SMP_W     = 10
SYM_W     = 10
TAP_W     = 10
ERR_W     = 8
ACC_W     = 24
PHASE_W   = 16
MU_W      = 10
LLR_W     = 5
SEQ_W     = 16
SLOT_W    = 60
TUSER_W   = 4
GAIN_W    = 12
LOCK_W    = 8
NV_W      = 16
DEC_W     = 6
SLIP_W    = 8
OFFS_W    = 6
POS_W     = 13
PADDR_W   = 12

HDR_LEN    = 64
MAX_PILOTS = 128

SEQ_MOD = 1 << SEQ_W

# -----------------------------------------------------------------------------
# Unit latencies without build dependence
# -----------------------------------------------------------------------------
LAT_INGRESS = 14
LAT_INTERP  = 18
LAT_FOE     = 4
LAT_ERR     = 6
LAT_DEMAP   = 12

def clog2(value):
    return (value - 1).bit_length()


BUILD_SIZES = {
    "full":    (64, 24),
    "reduced": (8, 8),
    "formal":  (4, 8),
}


@dataclass(frozen=True)
class Build:
    name: str
    lanes: int
    max_taps: int
    symbols: int = field(init=False)
    itp_lanes: int = field(init=False)
    win_len: int = field(init=False)
    in_data_w: int = field(init=False)
    cpr_lookahead: int = field(init=False)
    seg_blocks: int = field(init=False)
    lat_cpr: int = field(init=False)
    lat_frame: int = field(init=False)
    lat_mimo: int = field(init=False)
    lat_grad: int = field(init=False)
    upd_delay: int = field(init=False)
    req_depth: int = field(init=False)
    lead_k: int = field(init=False)
    base_w: int = field(init=False)
    cnt_w: int = field(init=False)

    def __post_init__(self):
        put = lambda key, value: object.__setattr__(self, key, value)
        put("symbols", self.lanes // 2)
        put("itp_lanes", self.lanes + 2)
        put("win_len", self.lanes + 3)
        put("in_data_w", self.lanes * 4 * IN_W)
        put("cpr_lookahead", 32 // self.symbols)
        put("seg_blocks", 128 // self.symbols)
        put("lat_cpr", 27 + self.cpr_lookahead)
        put("lat_frame", 10 + self.seg_blocks)
        put("lat_mimo", 3 + (clog2(2 * self.max_taps) + 1) // 2)
        put("lat_grad", 5 + (clog2(self.symbols) + 1) // 2)
        put("upd_delay", self.lat_mimo + LAT_FOE + self.lat_cpr + LAT_ERR + self.lat_grad)
        put("req_depth", self.lat_mimo + LAT_FOE + self.lat_cpr + self.lat_frame + LAT_DEMAP)
        put("lead_k", max(self.req_depth, self.upd_delay) + 4 + 16)
        put("base_w", (self.win_len - 1).bit_length())
        put("cnt_w", self.itp_lanes.bit_length())


def build(name="full"):
    lanes, max_taps = BUILD_SIZES[name]
    return Build(name, lanes, max_taps)


def build_for_data_width(bits):
    for name, (lanes, _) in BUILD_SIZES.items():
        if lanes * 4 * IN_W == bits:
            return build(name)
    raise ValueError(f"no build has an input word of {bits} bits")
