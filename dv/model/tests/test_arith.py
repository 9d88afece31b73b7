# =============================================================================
# test_arith.py : rounding, tables, CORDIC and LLR self-tests
# =============================================================================

import math

import numpy as np

from dl_model.demap import llr
from dl_model.fixed import rnd, sat, seq_ge, seq_in
from dl_model.foe import sincos, vector_angle, vector_angle_scalar
from dl_model.ingress import SKEW_TABLE


def test_round_ties_up_and_saturate():
    assert rnd(np.array([3, -3, 2, -2, 1, -1]), 1).tolist() == [2, -1, 1, -1, 1, 0]
    assert sat(np.array([600, -600, 511, -512]), 10).tolist() == [511, -512, 511, -512]


def test_serial_sequence_compare():
    assert seq_ge(5, 65530)
    assert not seq_ge(65530, 5)
    assert seq_in(65535, 2, 0)
    assert not seq_in(65535, 1, 0)


def test_skew_table_unity_and_gain():
    assert SKEW_TABLE[0].tolist() == [0, 0, 0, 1024, 0, 0, 0, 0]
    assert all(abs(int(row.sum()) - 1024) <= 2 for row in SKEW_TABLE)
    assert SKEW_TABLE[8][3] == SKEW_TABLE[8][4]


def test_cordic_close_to_atan2():
    rng = np.random.default_rng(5)
    x = rng.integers(-2 ** 26, 2 ** 26, 400)
    y = rng.integers(-2 ** 26, 2 ** 26, 400)
    angle = vector_angle(x, y)
    exact = (np.arctan2(y, x) / (2 * math.pi) * 65536) % 65536
    error = (angle - exact + 32768) % 65536 - 32768
    assert np.abs(error).max() < 8
    assert all(vector_angle_scalar(a, b) == c for a, b, c in zip(x[:40], y[:40], angle[:40]))


def test_sine_table_quadrants():
    cos, sin = sincos(np.array([0, 16384, 32768, 49152]))
    assert cos.tolist() == [1024, 0, -1024, 0]
    assert sin.tolist() == [0, 1024, 0, -1024]


def test_llr_sign_agrees_with_decision():
    x = np.arange(-512, 512)
    for nv in (0, 1, 2, 3, 100, 1024, 4095, 40000, 65535):
        values = llr(x, nv)
        assert np.all(values != 0)
        assert np.all((values > 0) == (x >= 0))
        assert np.all(np.abs(values) <= 15)


def test_llr_scale():
    # 512*x/nv at nv = 1024 is x/2
    assert llr(np.array([20, -20]), 1024).tolist() == [10, -10]
