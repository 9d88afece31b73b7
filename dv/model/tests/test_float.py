# =============================================================================
# test_float.py : floating-point model against the output format
# =============================================================================

import numpy as np
import pytest

from dl_model.demap import rail_labels, symbol_llrs
from dl_model.qam import FMT_16QAM, FMT_64QAM, FMT_QPSK, GRID, level_value
from float_model import Constellation, gray_levels

FORMATS = {"qpsk": FMT_QPSK, "16qam": FMT_16QAM, "64qam": FMT_64QAM}


@pytest.mark.parametrize("name", sorted(FORMATS))
def test_labels_follow_output_format(name):
    fmt = FORMATS[name]
    levels, step = GRID[fmt]
    float_levels = gray_levels(levels.bit_length() - 1)
    for index, label in enumerate(rail_labels(fmt)):
        assert float_levels[label] * step == level_value(index, fmt)


@pytest.mark.parametrize("name", sorted(FORMATS))
def test_llr_signs_match_bit_true(name):
    fmt = FORMATS[name]
    const = Constellation(name)
    _, step = GRID[fmt]
    rng = np.random.default_rng(11)
    r = rng.integers(-400, 400, size=(4000, 2))
    # Keep clear of the decision thresholds, where the float LLR is near 0
    r = r[np.all(r % step != 0, axis=1)]
    symbols = (r[:, 0] + 1j * r[:, 1]) / step * const.scale
    float_llr = const.llr(symbols, 1.0)
    fixed_llr = symbol_llrs(r, 1000, fmt)
    assert float_llr.shape == fixed_llr.shape
    assert np.array_equal(float_llr < 0, fixed_llr < 0)


@pytest.mark.parametrize("name", sorted(FORMATS))
def test_bits_round_trip(name):
    const = Constellation(name)
    bits = const.random_bits(np.random.default_rng(3), (2, 500))
    symbols = const.map(bits)
    assert np.array_equal(const.decide(symbols), bits)
    sign = bits[..., 0] == 1
    assert np.array_equal(sign, symbols.real < 0)
    assert np.array_equal(bits[..., const.dim_bits] == 1, symbols.imag < 0)
