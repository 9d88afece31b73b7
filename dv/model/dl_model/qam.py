# =============================================================================
# qam.py : format grids, decisions, rings and Gray labels
# =============================================================================

import numpy as np

FMT_QPSK  = 0
FMT_16QAM = 1
FMT_64QAM = 2

P_REF = 32768

# Levels per rail and the ideal level step at the reference power
GRID = {
    FMT_QPSK:  (2, 128.0),
    FMT_16QAM: (4, float(np.sqrt(P_REF / 10))),
    FMT_64QAM: (8, float(np.sqrt(P_REF / 42))),
}

# Integer levels and decision thresholds at full scale
LEVELS = {
    FMT_QPSK:  (-128, 128),
    FMT_16QAM: (-172, -57, 57, 172),
    FMT_64QAM: (-196, -140, -84, -28, 28, 84, 140, 196),
}
THRESHOLDS = {
    FMT_QPSK:  (0,),
    FMT_16QAM: (-114, 0, 115),
    FMT_64QAM: (-168, -112, -56, 0, 56, 112, 168),
}

# The same at the quarter scale of the blind phase search
QUARTER_LEVELS = {
    FMT_QPSK:  (-32, 32),
    FMT_16QAM: (-43, -14, 14, 43),
    FMT_64QAM: (-49, -35, -21, -7, 7, 21, 35, 49),
}
QUARTER_THRESHOLDS = {
    FMT_QPSK:  (0,),
    FMT_16QAM: (-28, 0, 29),
    FMT_64QAM: (-42, -28, -14, 0, 14, 28, 42),
}

# Reference point of a known symbol per rail
KNOWN_LEVEL         = 128
KNOWN_QUARTER_LEVEL = 32

# RDE radii and thresholds in units of 64 LSB^2
RING_RADIUS = {
    FMT_QPSK:  (512,),
    FMT_16QAM: (102, 512, 922),
    FMT_64QAM: (24, 122, 219, 317, 414, 610, 707, 902, 1195),
}
RING_THRESHOLD = {
    FMT_QPSK:  (),
    FMT_16QAM: (269, 702),
    FMT_64QAM: (64, 168, 266, 365, 508, 658, 802, 1044),
}
KNOWN_RING = 512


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
# Decisions by constant thresholds
# -----------------------------------------------------------------------------
def level_index(value, fmt, thresholds=THRESHOLDS):
    """Number of thresholds at or below the value."""
    value = np.asarray(value, dtype=np.int64)
    index = np.searchsorted(thresholds[grid_format(fmt)], value, side="right")
    return np.asarray(index, dtype=np.int64)


def level_value(index, fmt):
    """Level of an index. An index beyond the grid, as the decision of a lane
    of another format gives, takes the outer level."""
    levels = np.array(LEVELS[grid_format(fmt)], dtype=np.int64)
    return levels[np.minimum(np.asarray(index, dtype=np.int64), len(levels) - 1)]


def quarter_level(value, fmt):
    """Decided level of a quarter-scale rail value."""
    index = level_index(value, fmt, QUARTER_THRESHOLDS)
    return np.array(QUARTER_LEVELS[grid_format(fmt)], dtype=np.int64)[index]


def known_point(value, level=KNOWN_LEVEL):
    """Reference point of a known symbol, per rail by its sign."""
    return np.where(np.asarray(value) >= 0, level, -level)


def decision_code(r, fmt):
    """dec[2:0] from the real rail, dec[5:3] from the imaginary rail."""
    return level_index(r[..., 0], fmt) | (level_index(r[..., 1], fmt) << 3)


def decision_value(dec, fmt):
    dec = np.asarray(dec, dtype=np.int64)
    return np.stack([level_value(dec & 7, fmt), level_value((dec >> 3) & 7, fmt)], axis=-1)


def level_mask(fmt):
    """m = L - 1, which mirrors a level index when its rail is negated."""
    return grid(fmt)[0] - 1


# -----------------------------------------------------------------------------
# RDE rings
# -----------------------------------------------------------------------------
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
