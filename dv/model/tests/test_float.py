# =============================================================================
# test_float.py : floating-point model against the output format
# =============================================================================

import numpy as np
import pytest

from dl_model.demap import rail_labels, symbol_llrs
from dl_model.qam import FMT_16QAM, FMT_64QAM, FMT_QPSK, GRID, level_value
from float_model import (SINC_HALF, Constellation, FrameFormat, farrow_weights, fractional_delay, gray_levels,
                         sinc_weights, transmit, windowed_sinc)

FORMATS = {"qpsk": FMT_QPSK, "16qam": FMT_16QAM, "64qam": FMT_64QAM}


@pytest.mark.parametrize("name", sorted(FORMATS))
def test_labels_follow_output_format(name):
    fmt = FORMATS[name]
    levels, step = GRID[fmt]
    float_levels = gray_levels(levels.bit_length() - 1)
    for index, label in enumerate(rail_labels(fmt)):
        assert np.floor(float_levels[label] * step + 0.5) == level_value(index, fmt)


@pytest.mark.parametrize("name", sorted(FORMATS))
def test_llr_signs_match_bit_true(name):
    fmt = FORMATS[name]
    const = Constellation(name)
    _, step = GRID[fmt]
    rng = np.random.default_rng(11)
    r = rng.integers(-400, 400, size=(4000, 2))
    # Keep two LSB clear of the ideal thresholds, the even multiples of the
    # step, where the float LLR is near 0 and the integer thresholds differ
    edge = np.abs(r / (2 * step) - np.round(r / (2 * step))) * 2 * step
    r = r[np.all(edge > 2, axis=1)]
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


# -----------------------------------------------------------------------------
# Data-aided frequency recovery and cycle slips
# -----------------------------------------------------------------------------
def known_superframe(frame, rng, const):
    marks = frame.marks()
    codes = rng.integers(0, 4, size=(2, frame.length))
    corners = const.corner * np.exp(1j * (np.pi / 4 + np.pi / 2 * codes))
    return np.where(marks > 0, corners, 0), marks


def test_data_aided_frequency_finds_and_tracks_the_offset():
    from float_model import FrameFormat, RxConfig, data_aided_frequency

    rng = np.random.default_rng(2)
    cfg = RxConfig(fmt="16qam", lanes=8, frame=FrameFormat(16, 12), foe_kp_shift=9, foe_ki_shift=12,
                   foe_delay=24)
    const = Constellation("16qam")
    known, marks = known_superframe(cfg.frame, rng, const)
    frames = 30
    count = frames * cfg.frame.length
    data = const.map(const.random_bits(rng, (2, count)))
    tiled = np.tile(known, (1, frames))
    sent = np.where(np.tile(marks, frames) > 0, tiled, data)
    offset = 0.003
    noise = 0.05 * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
    received = np.roll(sent, 37, axis=1) * np.exp(2j * np.pi * (offset * np.arange(count) + 0.1)) + noise
    out, freqs, found = data_aided_frequency(received, cfg, known, start=100)
    assert [sequence for _, sequence in found] == [0, 1]
    assert all((position - 37) % cfg.frame.length == 0 for position, _ in found)
    # The pilot loop rings at these gains as the bit-true loop does
    assert abs(np.mean(freqs[-300:]) - offset) < 3e-5
    # The derotated pilots of output 0 hold one phase at the end
    tail = np.arange(count - 1024, count)
    pilots = tail[(np.tile(marks, frames)[(tail - 37) % count] == 2)]
    phases = np.angle(out[0, pilots] * np.conj(np.roll(sent, 37, axis=1)[0, pilots]))
    assert np.std(phases) < 0.15


def test_cycle_slip_correction_follows_the_pilot_rules():
    from float_model import correct_cycle_slips

    rng = np.random.default_rng(6)
    count = 400
    sent = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, size=(2, count))))
    pilot_known = np.where(np.arange(count) % 16 == 0, sent, 0)
    turn = np.ones((2, count), dtype=complex)
    turn[0, 150:] = 1j
    turn[1, 155:] = -1
    jumps = np.zeros((2, count), dtype=bool)
    jumps[0, 150] = True
    r, slips = correct_cycle_slips(sent * turn, jumps, pilot_known)
    assert slips == [1, 1]
    assert np.allclose(r[0], sent[0])
    # Without a flag the correction starts at the pilot at 160, repeated at 176
    assert np.allclose(r[1, :155], sent[1, :155]) and np.allclose(r[1, 160:], sent[1, 160:])
    assert np.allclose(r[1, 155:160], -sent[1, 155:160])


def test_cycle_slip_correction_keeps_pilots_outside_the_cone():
    from float_model import correct_cycle_slips

    rng = np.random.default_rng(7)
    count = 400
    sent = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, size=(2, count))))
    pilot_known = np.where(np.arange(count) % 16 == 0, sent, 0)
    received = sent.copy()
    jumps = np.zeros((2, count), dtype=bool)
    jumps[:, 150] = True
    # Output 0: a pilot just past the boundary after a flag is no slip
    received[0, 160] *= np.exp(1j * np.radians(46))
    # Output 1: a slip whose first pilot is 35 degrees off is taken at the next one
    received[1, 150:] *= 1j
    received[1, 160] *= np.exp(1j * np.radians(35))
    r, slips = correct_cycle_slips(received, jumps, pilot_known)
    assert slips == [0, 1]
    assert np.allclose(np.delete(r[0], 160), np.delete(sent[0], 160))
    assert np.allclose(np.delete(r[1], 160), np.delete(sent[1], 160))


# -----------------------------------------------------------------------------
# Reference interpolator
# -----------------------------------------------------------------------------
# Raised-cosine spectrum of RRC 0.25 at two samples per symbol, per sample rate
def signal_spectrum(freq):
    edge = np.abs(freq) * 2
    low, high = 0.375, 0.625
    middle = 0.5 * (1 + np.cos(np.pi / 0.25 * (edge - low)))
    return np.where(edge <= low, 1.0, np.where(edge >= high, 0.0, middle))


def in_band_error_db(weights, offsets, mu):
    freq = np.linspace(-0.5, 0.5, 2001)
    response = np.exp(2j * np.pi * freq[:, None] * (offsets[None, :] - mu)) @ weights
    spectrum = signal_spectrum(freq)
    return 10 * np.log10(np.sum(np.abs(response - 1) ** 2 * spectrum) / np.sum(spectrum))


def test_windowed_sinc_error_is_negligible_in_band():
    offsets = np.arange(-SINC_HALF + 1, SINC_HALF + 1)
    fractions = np.linspace(0, 1, 33)
    sinc = max(in_band_error_db(sinc_weights(mu), offsets, mu) for mu in fractions)
    cubic = max(in_band_error_db(farrow_weights(mu), np.arange(-1, 3), mu) for mu in fractions)
    assert sinc < -90
    assert cubic > -30


def test_windowed_sinc_resamples_the_sent_waveform():
    tx = transmit(24, "64qam", FrameFormat(16, 12), np.random.default_rng(5))
    samples = tx.samples[0]
    count = samples.size
    position = np.arange(256, count - 256) + 0.37
    expected = fractional_delay(samples, -0.37)[256:count - 256]
    error = windowed_sinc(samples, position) - expected
    assert 10 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(expected) ** 2)) < -70

