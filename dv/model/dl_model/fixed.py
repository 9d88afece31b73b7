# =============================================================================
# fixed.py : two's complement rounding, saturation and wrap
# =============================================================================

import numpy as np

from .params import SEQ_MOD

# The clip ufunc itself skips the argument handling of np.clip, which
# dominated the cost of clipping a block of a few symbols
try:
    from numpy._core.umath import clip as clip_ufunc
except ImportError:
    from numpy.core.umath import clip as clip_ufunc


def wrap(value, width):
    """Keep the low width bits as a signed number."""
    half = 1 << (width - 1)
    return ((np.asarray(value, dtype=np.int64) + half) & ((1 << width) - 1)) - half


def wrap_u(value, width):
    return np.asarray(value, dtype=np.int64) & ((1 << width) - 1)


def sat(value, width):
    """Clip to the signed range of width bits."""
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1

    # A scalar is clipped in Python, which is several times faster than the
    # array path, and still returned as np.int64 like the array path does
    if type(value) in (int, np.int64):
        return np.int64(min(max(value, low), high))
    return clip_ufunc(np.asarray(value, dtype=np.int64), low, high)


def sat_u(value, width):
    return clip_ufunc(np.asarray(value, dtype=np.int64), 0, (1 << width) - 1)


def sat_sym(value, width):
    """Symmetric clip, used only where a unit asks for it."""
    high = (1 << (width - 1)) - 1
    return clip_ufunc(np.asarray(value, dtype=np.int64), -high, high)


def rnd(value, shift):
    """Add half an LSB of the result, then shift right (ties toward +inf)."""
    value = np.asarray(value, dtype=np.int64)
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def rnd_sat(value, shift, width):
    return sat(rnd(value, shift), width)


def asr(value, shift):
    return np.asarray(value, dtype=np.int64) >> shift


def to_unsigned(value, width):
    return int(value) & ((1 << width) - 1)


def from_unsigned(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Block sequence numbers
# -----------------------------------------------------------------------------
def seq_add(seq, count):
    return (seq + count) % SEQ_MOD


def seq_ge(a, b):
    return ((a - b) % SEQ_MOD) < SEQ_MOD // 2


def seq_in(first, count, target):
    return ((target - first) % SEQ_MOD) < count
