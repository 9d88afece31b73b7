# =============================================================================
# test_grid.py : grid tables against the formulas of the reference power
# =============================================================================

import math

import numpy as np
import pytest

from dl_model.demap import LLR_NUMERATOR, LLR_SHIFT, RECIPROCAL, magnitude, scale
from dl_model.err import DD_GAIN
from dl_model.qam import (FMT_16QAM, FMT_64QAM, FMT_QPSK, KNOWN_RING, LEVELS, P_REF, QUARTER_LEVELS,
                          QUARTER_THRESHOLDS, RING_RADIUS, RING_THRESHOLD, THRESHOLDS, known_point,
                          level_index, level_mask, quarter_level, ring_radius)

FORMATS = (FMT_QPSK, FMT_16QAM, FMT_64QAM)
SIZE = {FMT_QPSK: 2, FMT_16QAM: 4, FMT_64QAM: 8}


# =============================================================================
# Formulas
# =============================================================================
def step_of(fmt):
    """G with the mean power 2*(L*L - 1)*G*G/3 at P_REF."""
    size = SIZE[fmt]
    return math.sqrt(3 * P_REF / (2 * (size * size - 1)))


def ideal_levels(fmt, divisor=1):
    size = SIZE[fmt]
    return [(2 * i - size + 1) * step_of(fmt) / divisor for i in range(size)]


def integer_levels(fmt, divisor=1):
    return [math.floor(x + 0.5) for x in ideal_levels(fmt, divisor)]


def integer_thresholds(levels):
    return [math.ceil((a + b) / 2) for a, b in zip(levels, levels[1:])]


def point_powers(fmt):
    """Distinct squared moduli of the ideal points in units of G^2."""
    odd = range(1, SIZE[fmt], 2)
    return sorted({a * a + b * b for a in odd for b in odd})


# =============================================================================
# Levels and thresholds
# =============================================================================
@pytest.mark.parametrize("fmt", FORMATS)
def test_steps_give_the_reference_power(fmt):
    levels = ideal_levels(fmt)
    power = 2 * sum(x * x for x in levels) / len(levels)
    assert power == pytest.approx(P_REF)
    if fmt == FMT_QPSK:
        assert step_of(fmt) == 128


@pytest.mark.parametrize("fmt", FORMATS)
def test_full_scale_tables(fmt):
    assert list(LEVELS[fmt]) == integer_levels(fmt)
    assert list(THRESHOLDS[fmt]) == integer_thresholds(integer_levels(fmt))


@pytest.mark.parametrize("fmt", FORMATS)
def test_quarter_scale_tables(fmt):
    assert list(QUARTER_LEVELS[fmt]) == integer_levels(fmt, 4)
    assert list(QUARTER_THRESHOLDS[fmt]) == integer_thresholds(integer_levels(fmt, 4))


def test_qpsk_keeps_the_first_release_levels():
    assert LEVELS[FMT_QPSK] == (-128, 128) and THRESHOLDS[FMT_QPSK] == (0,)
    assert QUARTER_LEVELS[FMT_QPSK] == (-32, 32)


@pytest.mark.parametrize("fmt", FORMATS)
def test_decision_is_the_nearest_integer_level_ties_up(fmt):
    levels = np.array(integer_levels(fmt))
    values = np.arange(-512, 512)
    gap = np.abs(values[:, None] - levels[None, :])
    nearest = len(levels) - 1 - np.argmin(gap[:, ::-1], axis=1)
    assert np.array_equal(level_index(values, fmt), nearest)
    assert level_index(-512, fmt) == 0 and level_index(511, fmt) == len(levels) - 1


@pytest.mark.parametrize("fmt", FORMATS)
def test_quarter_decision_is_the_nearest_quarter_level(fmt):
    levels = np.array(integer_levels(fmt, 4))
    values = np.arange(-256, 256)
    gap = np.abs(values[:, None] - levels[None, :])
    nearest = levels[len(levels) - 1 - np.argmin(gap[:, ::-1], axis=1)]
    assert np.array_equal(quarter_level(values, fmt), nearest)


def test_format_three_is_qpsk():
    values = np.arange(-512, 512)
    assert np.array_equal(level_index(values, 3), level_index(values, FMT_QPSK))
    assert np.array_equal(quarter_level(values, 3), quarter_level(values, FMT_QPSK))


def test_known_points_and_rotation_masks():
    assert known_point(np.array([-512, -1, 0, 511])).tolist() == [-128, -128, 128, 128]
    assert known_point(np.array([-1, 0]), 32).tolist() == [-32, 32]
    assert [level_mask(f) for f in (0, 1, 2, 3)] == [1, 3, 7, 1]


# =============================================================================
# Rings
# =============================================================================
@pytest.mark.parametrize("fmt", FORMATS)
def test_rings_and_thresholds(fmt):
    unit = step_of(fmt) ** 2 / 64
    powers = point_powers(fmt)
    assert list(RING_RADIUS[fmt]) == [math.floor(n * unit + 0.5) for n in powers]
    expect = [math.ceil(((math.sqrt(a) + math.sqrt(b)) / 2) ** 2 * unit) for a, b in zip(powers, powers[1:])]
    assert list(RING_THRESHOLD[fmt]) == expect
    assert KNOWN_RING == P_REF // 64


@pytest.mark.parametrize("fmt", (FMT_16QAM, FMT_64QAM))
def test_ring_choice_is_the_nearest_ideal_amplitude(fmt):
    unit = step_of(fmt) ** 2 / 64
    amplitudes = np.sqrt(np.array(point_powers(fmt)) * unit)
    q = np.arange(0, 4096)
    nearest = np.array(RING_RADIUS[fmt])[np.argmin(np.abs(np.sqrt(q)[:, None] - amplitudes[None, :]), axis=1)]
    differ = np.nonzero(ring_radius(q, fmt) != nearest)[0]
    # Only a value rounded up onto a threshold may differ
    assert all(min(abs(int(q[i]) - t) for t in RING_THRESHOLD[fmt]) <= 1 for i in differ)


# =============================================================================
# LLR scale
# =============================================================================
@pytest.mark.parametrize("fmt", FORMATS)
def test_scaled_reciprocal_tables(fmt):
    shift = {FMT_QPSK: 0, FMT_16QAM: 2, FMT_64QAM: 3}[fmt]
    numerator = math.floor(512 * step_of(fmt) + 0.5) * 2 ** shift // 4
    assert LLR_SHIFT[fmt] == shift and LLR_NUMERATOR[fmt] == numerator
    table = [math.floor(numerator / (64 + f) + 0.5) for f in range(64)]
    assert RECIPROCAL[fmt] == table
    assert all(value < 512 for value in table)
    ends = {FMT_QPSK: (256, 129), FMT_16QAM: (458, 231), FMT_64QAM: (447, 225)}[fmt]
    assert (table[0], table[-1]) == ends


@pytest.mark.parametrize("fmt", FORMATS)
def test_llr_scale_is_four_g_t_over_nv(fmt):
    """The scaled table gives 4*G*t/nv within the rounding of the table and
    of the final shift."""
    g = step_of(fmt)
    for nv in (700, 1000, 2900, 6000, 20000):
        for t in (1, 3, 10, 40):
            ideal = 4 * g * t / nv
            if ideal < 1 or ideal > 15:
                continue
            got = int(scale(np.array([t]), nv, fmt)[0])
            assert abs(got - ideal) <= 0.5 + 0.02 * ideal, (nv, t, got, ideal)


@pytest.mark.parametrize("fmt,bits", [(FMT_16QAM, 2), (FMT_64QAM, 3)])
def test_llr_magnitude_follows_the_ideal_max_log(fmt, bits):
    """t against |D1 - D0|/(4*G) on the ideal grid, with its breaks moved to
    the integer thresholds: continuous, within a few LSB, zero where a bit
    changes at a threshold."""
    g = step_of(fmt)
    levels = np.array(ideal_levels(fmt))
    size = SIZE[fmt]
    labels = np.array([(i ^ (i >> 1)) ^ (size // 2) for i in range(size)])
    a = np.arange(0, 513)
    for bit in range(bits):
        ones = (labels >> (bits - 1 - bit)) & 1 == 1
        squared = (a[:, None] - levels[None, :]) ** 2
        ideal = np.abs(squared[:, ones].min(axis=1) - squared[:, ~ones].min(axis=1)) / (4 * g)
        t = magnitude(a, fmt, bit)
        assert np.all(np.abs(np.diff(t)) <= bits + 1)
        assert np.max(np.abs(t - ideal)) <= 0.3 * bits + 0.3
        changes = [THRESHOLDS[fmt][k] for k in range(size - 1)
                   if THRESHOLDS[fmt][k] > 0 and ones[k] != ones[k + 1]]
        for edge in changes:
            assert magnitude(np.array([edge]), fmt, bit)[0] == 0


# =============================================================================
# CMA radius and DD factor
# =============================================================================
def superframe_radius(fmt, period, groups):
    """E|s|^4/(64*E|s|^2) over one superframe, enumerated."""
    levels = np.array(ideal_levels(fmt))
    points = (levels[:, None] ** 2 + levels[None, :] ** 2).ravel()
    length = 64 + period * groups
    known = 64 + groups
    second = known * P_REF + (length - known) * points.mean()
    fourth = known * P_REF ** 2 + (length - known) * (points ** 2).mean()
    return math.floor(fourth / second / 64 + 0.5)


@pytest.mark.parametrize("period,groups,expect", [(64, 31, (512, 668, 698)), (16, 12, (512, 627, 649))])
def test_cma_radius_of_the_sent_superframe(period, groups, expect):
    assert tuple(superframe_radius(fmt, period, groups) for fmt in FORMATS) == expect


def test_dd_factor():
    assert DD_GAIN == 512
