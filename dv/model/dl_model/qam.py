# =============================================================================
# qam.py : format grids, decisions, rings and Gray labels
# =============================================================================

import math

import numpy as np

FMT_QPSK  = 0
FMT_16QAM = 1
FMT_64QAM = 2

GRID_SPAN = 256

# Levels per rail and level step
GRID = {
    FMT_QPSK:  (2, 128),
    FMT_16QAM: (4, 64),
    FMT_64QAM: (8, 32),
}

# RDE radii and thresholds in units of 64 LSB^2
RING_RADIUS = {
    FMT_QPSK:  (512,),
    FMT_16QAM: (128, 640, 1152),
    FMT_64QAM: (32, 160, 288, 416, 544, 800, 928, 1184, 1568),
}


def grid_format(fmt):
    """The unused code 3 is QPSK."""
    return fmt if fmt in GRID else FMT_QPSK


def is_qam(fmt):
    return grid_format(fmt) != FMT_QPSK


def grid(fmt):
    return GRID[grid_format(fmt)]


def by_lane_format(fmt, compute):
    """compute(f) for each format f in fmt, one per output and lane; every
    symbol keeps the value of its own format."""
    fmt = np.asarray(fmt)
    if fmt.ndim == 0:
        return compute(int(fmt))
    formats = np.unique(fmt)
    result = compute(int(formats[0]))
    for other in formats[1:]:
        value = compute(int(other))
        mask = (fmt == other).reshape(fmt.shape + (1,) * (np.ndim(value) - fmt.ndim))
        result = np.where(mask, value, result)
    return result


# -----------------------------------------------------------------------------
# Decisions on the full-scale grid
# -----------------------------------------------------------------------------
def level_index(value, fmt):
    levels, step = grid(fmt)
    value = np.asarray(value, dtype=np.int64)
    shift = (2 * step).bit_length() - 1
    index = (value + GRID_SPAN) >> shift
    index = np.where(value >= GRID_SPAN, levels - 1, index)
    return np.where(value < -GRID_SPAN, 0, index)


def level_value(index, fmt):
    levels, step = grid(fmt)
    return (2 * np.asarray(index, dtype=np.int64) - levels + 1) * step


def decision_code(r, fmt):
    """dec[2:0] from the real rail, dec[5:3] from the imaginary rail."""
    return level_index(r[..., 0], fmt) | (level_index(r[..., 1], fmt) << 3)


def decision_value(dec, fmt):
    dec = np.asarray(dec, dtype=np.int64)
    return np.stack([level_value(dec & 7, fmt), level_value((dec >> 3) & 7, fmt)], axis=-1)


# -----------------------------------------------------------------------------
# RDE rings
# -----------------------------------------------------------------------------
def ring_thresholds(fmt):
    """T[j] for j >= 1: the squared mean of neighbouring amplitudes, rounded up."""
    radii = RING_RADIUS[grid_format(fmt)]
    return tuple(math.ceil(((math.sqrt(a) + math.sqrt(b)) / 2) ** 2) for a, b in zip(radii, radii[1:]))


RING_THRESHOLD = {fmt: ring_thresholds(fmt) for fmt in RING_RADIUS}


def ring_radius(q, fmt):
    """Radius of the largest ring index j with q >= T[j]."""
    fmt = grid_format(fmt)
    radii = np.array(RING_RADIUS[fmt], dtype=np.int64)
    index = np.zeros(np.shape(q), dtype=np.int64)
    for threshold in RING_THRESHOLD[fmt]:
        index += np.asarray(q) >= threshold
    return radii[index]


# -----------------------------------------------------------------------------
# Gray labels of the level indices
# -----------------------------------------------------------------------------
def gray_labels(fmt):
    levels, _ = grid(fmt)
    return np.array([i ^ (i >> 1) for i in range(levels)], dtype=np.int64)
