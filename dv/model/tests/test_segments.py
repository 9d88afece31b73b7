# =============================================================================
# test_segments.py : estimator windows cut at format changes, known symbols
# =============================================================================

from dataclasses import replace

import numpy as np

from cpr_vectors import cpr_stimulus
from dl_model.config import Config
from dl_model.cpr import Cpr, search_distances, search_estimate
from dl_model.foe import MARK_DATA, MARK_HEADER, MARK_PILOT, complex_square, rnd, signed16, vector_angle
from dl_model.frame import rotate
from dl_model.params import build
from dl_model.qam import FMT_16QAM, FMT_64QAM, FMT_QPSK, decision_code


# =============================================================================
# Known symbols in the search
# =============================================================================
def test_known_symbol_is_searched_on_the_qpsk_ring():
    # (128, 128) is no 16QAM point, but a pilot there has distance 0 at b = 16
    x = np.array([[[128, 128], [128, 128]]])
    marks = np.array([[MARK_PILOT, MARK_DATA]])
    d = search_distances(x, FMT_16QAM, marks)
    assert d[0, 0, 16] == 0
    # As data the rails at 32 decide to the quarter-scale level 43
    assert d[0, 1, 16] == 2 * 11 ** 2
    header = search_distances(x, FMT_64QAM, np.array([[MARK_HEADER, MARK_HEADER]]))
    assert np.array_equal(header, search_distances(x, FMT_QPSK))


def test_qpsk_distances_ignore_the_marks():
    rng = np.random.default_rng(1)
    x = rng.integers(-512, 512, size=(2, 64, 2))
    marks = rng.integers(0, 3, size=(2, 64))
    assert np.array_equal(search_distances(x, FMT_QPSK, marks), search_distances(x, FMT_QPSK))


# =============================================================================
# Window segments
# =============================================================================
def run_lanes(sizes, stimulus, cfg, lane_fmt_of):
    cpr = Cpr(sizes)
    outputs = []
    for step in stimulus.steps + [None] * sizes.lat_cpr:
        seq = step.sb.seq if step is not None else None
        out = cpr.step(step, cfg, lane_fmt_of(seq))
        if out is not None and out.live:
            outputs.append(out)
    return outputs


def test_windows_restart_at_the_first_symbol_of_the_new_format():
    sizes = build("reduced")
    s = sizes.symbols
    blocks, change = 60, 30 * s + 3
    stimulus = cpr_stimulus(sizes, FMT_QPSK, blocks=blocks, ebn0_db=30.0, linewidth=0.0, seed=4, phase=0.04,
                            switch=(30, FMT_64QAM), pilots=16)
    cfg = replace(Config(), cpr_window=32)

    def lane_fmt_of(seq):
        fmt = np.full((2, s), FMT_QPSK)
        if seq is not None:
            position = seq * s + np.arange(s)
            fmt[:, position >= change] = FMT_64QAM
        return fmt

    outputs = run_lanes(sizes, stimulus, cfg, lane_fmt_of)
    theta = np.concatenate([o.theta for o in outputs], axis=1)

    # Direct sums over each segment
    x = np.concatenate([step.data for step in stimulus.steps if step is not None], axis=1)
    marks = np.concatenate([step.ksb_mark for step in stimulus.steps if step is not None], axis=1)
    count = x.shape[1]
    h = 16
    v = rnd(complex_square(rnd(complex_square(x), 5)), 10)
    d = search_distances(x, FMT_64QAM, marks)
    for n in range(count):
        low, high = (max(n - h, 0), min(n + h, change)) if n < change else (max(n - h, change), min(n + h, count))
        if n < change:
            total = v[:, low:high].sum(axis=1)
            raw = signed16(vector_angle(total[:, 0], total[:, 1]) + 32768) >> 2
        else:
            raw = search_estimate(d[:, low:high].sum(axis=1)[:, None, :])[:, 0]
        assert np.array_equal(theta[:, n] % 16384, raw % 16384), n


def test_first_live_symbol_starts_no_segment():
    """A stream in one format from reset on gives the windows of a stream
    without segments."""
    sizes = build("reduced")
    stimulus = cpr_stimulus(sizes, FMT_16QAM, blocks=20, ebn0_db=20.0, linewidth=0.0, seed=6, phase=0.1)
    cfg = replace(Config(), fmt=FMT_16QAM)
    plain = run_lanes(sizes, stimulus, cfg, lambda seq: None)
    cpr = Cpr(sizes)
    assert cpr.segment_count.tolist() == [0, 0]
    outputs = [cpr.step(step, cfg) for step in stimulus.steps + [None] * sizes.lat_cpr]
    assert cpr.segment_count.tolist() == [0, 0]
    assert [o.theta.tolist() for o in outputs if o is not None and o.live] == [o.theta.tolist() for o in plain]


# =============================================================================
# Rotated decisions
# =============================================================================
def test_rotation_mirrors_the_level_index_of_each_format():
    rng = np.random.default_rng(2)
    r = rng.integers(-300, 300, size=(64, 2))
    # Keep off the thresholds, where a mirror and a new decision differ
    for fmt, mask in ((FMT_QPSK, 1), (FMT_16QAM, 3), (FMT_64QAM, 7)):
        clear = r[np.all([np.abs(np.abs(r) - t).min(axis=-1) > 1 for t in (0, 56, 112, 114, 115, 168)], axis=0)]
        dec = decision_code(clear, fmt)
        for v in range(4):
            turned, mirrored = rotate(clear, dec, v, mask)
            assert np.array_equal(mirrored, decision_code(turned, fmt)), (fmt, v)


def test_threshold_tie_is_mirrored_not_decided_again():
    # 115 and 0 lie on thresholds, and so do their negations only for 0
    r = np.array([[115, 0]])
    dec = decision_code(r, FMT_16QAM)
    turned, mirrored = rotate(r, dec, 2, 3)
    assert turned.tolist() == [[-115, 0]]
    assert mirrored.tolist() == [(3 - 3) | ((3 - 2) << 3)]
    assert decision_code(turned, FMT_16QAM).tolist() == [0 | (2 << 3)]
