# =============================================================================
# unitio.py : packed SystemVerilog words for the unit vector files
# =============================================================================

import numpy as np

from .fixed import from_unsigned
from .interp import Block
from .params import DEC_W, GAIN_W, LOCK_W, PHASE_W, SEQ_W, SLIP_W, SMP_W

SB_FIELDS = (
    ("live", 1),
    ("seq", SEQ_W),
    ("slip", 1),
    ("slip_syms", SLIP_W),
    ("shift", 2),
    ("shift_taps", 1),
    ("dropped", 4 * 2 * SMP_W),
    ("smp_cfg", 1),
    ("agc_gain", GAIN_W),
    ("ted_lock", LOCK_W),
    ("fo_final", 1),
)
SB_W = sum(width for _, width in SB_FIELDS)


# -----------------------------------------------------------------------------
# Arrays of {im, re} words and of plain fields, element 0 at the low end
# -----------------------------------------------------------------------------
def pack_complex(values, width):
    """values: [..., rail] with rail 0 = re; flattened in row-major order."""
    flat = np.asarray(values, dtype=np.int64).reshape(-1, 2)
    mask = (1 << width) - 1
    word = 0
    for k, (re, im) in enumerate(flat.tolist()):
        word |= (((im & mask) << width) | (re & mask)) << (2 * width * k)
    return word


def unpack_complex(word, shape, width):
    count = int(np.prod(shape))
    out = np.zeros((count, 2), dtype=np.int64)
    for k in range(count):
        element = word >> (2 * width * k)
        out[k, 0] = from_unsigned(element, width)
        out[k, 1] = from_unsigned(element >> width, width)
    return out.reshape(tuple(shape) + (2,))


def pack_fields(values, width):
    flat = np.asarray(values, dtype=np.int64).reshape(-1)
    mask = (1 << width) - 1
    word = 0
    for k, value in enumerate(flat.tolist()):
        word |= (value & mask) << (width * k)
    return word


def unpack_fields(word, shape, width, signed=False):
    count = int(np.prod(shape))
    mask = (1 << width) - 1
    out = np.zeros(count, dtype=np.int64)
    for k in range(count):
        value = (word >> (width * k)) & mask
        out[k] = from_unsigned(value, width) if signed else value
    return out.reshape(shape)


# -----------------------------------------------------------------------------
# Block sideband, blk_sb_t with seq at the top
# -----------------------------------------------------------------------------
def pack_sb(block):
    word = 0
    for name, width in SB_FIELDS:
        if name == "dropped":
            dropped = block.dropped if block.dropped is not None else np.zeros((2, 2, 2), dtype=np.int64)
            value = pack_complex(dropped, SMP_W)
        else:
            value = int(getattr(block, name))
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def unpack_sb(word):
    values = {}
    shift = SB_W
    for name, width in SB_FIELDS:
        shift -= width
        values[name] = (word >> shift) & ((1 << width) - 1)
    block = Block(values["seq"])
    for name in ("live", "slip", "slip_syms", "shift", "shift_taps", "smp_cfg", "agc_gain", "ted_lock",
                 "fo_final"):
        setattr(block, name, values[name])
    block.dropped = unpack_complex(values["dropped"], (2, 2), SMP_W)
    return block


# -----------------------------------------------------------------------------
# Symbol-domain words
# -----------------------------------------------------------------------------
def pack_ksb(mark, known):
    return pack_fields((np.asarray(mark) << 2) | np.asarray(known), 4)


def unpack_ksb(word, symbols):
    fields = unpack_fields(word, (2, symbols), 4)
    return fields >> 2, fields & 3


def pack_dec(dec):
    return pack_fields(dec, DEC_W)


def pack_phase(phase):
    return pack_fields(phase, PHASE_W)


def hexword(value):
    return f"{int(value):x}"


def parse_hex(token):
    return int(token, 16)
