# =============================================================================
# test_qam.py : grids, blind phase search, RDE, DD-LMS and QAM acquisition
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from cpr_vectors import cpr_stimulus
from dl_model.config import Config
from dl_model.cpr import BPS_COS, BPS_SIN, Cpr, search_distances, search_estimate
from dl_model.err import ERR_CMA, ERR_DD, ERR_RDE, Err, block_mode, mode_vector, rotate_back
from dl_model.interp import Block
from dl_model.mon import (ACQ_AGC, ACQ_CMA, ACQ_FOE_DA, ACQ_FRAME, ACQ_RDE, ACQ_TIMING, ACQ_TRACK,
                          SEP_WINDOW, Mon)
from dl_model.params import build
from dl_model.foe import MARK_DATA, MARK_HEADER, MARK_PILOT
from dl_model.qam import (FMT_16QAM, FMT_64QAM, FMT_QPSK, GRID, LEVELS, RING_RADIUS, RING_THRESHOLD,
                          decision_code, decision_value, ring_radius)
from qam_float import add_search_write, bps, dd_error, fixed_bps, rde_error, symbol_channel

FORMATS = (FMT_QPSK, FMT_16QAM, FMT_64QAM)


# =============================================================================
# Grid decisions
# =============================================================================
def test_decision_code_round_trip():
    r = np.array([[[-196, 196], [28, -84]]])
    dec = decision_code(r, FMT_64QAM)
    assert dec.tolist() == [[0 | (7 << 3), 4 | (2 << 3)]]
    assert np.array_equal(decision_value(dec, FMT_64QAM), r)


# =============================================================================
# Blind phase search arithmetic
# =============================================================================
def test_search_tables_follow_the_listed_values():
    assert BPS_COS.tolist() == [128, 128, 127, 127, 126, 124, 122, 121, 118, 116, 113, 110, 106, 103,
                                99, 95, 91]
    assert BPS_SIN.tolist() == [0, 6, 13, 19, 25, 31, 37, 43, 49, 55, 60, 66, 71, 76, 81, 86, 91]


def rail_distance_reference(u, fmt):
    levels, step = GRID[fmt]
    grid = np.floor((2 * np.arange(levels) - levels + 1) * step / 4 + 0.5)
    error = u[..., None] - grid
    # Reversed argmin takes the upper level on a tie
    upper = levels - 1 - np.argmin(np.abs(error)[..., ::-1], axis=-1)
    nearest = np.take_along_axis(error, upper[..., None], axis=-1)[..., 0]
    return np.minimum(np.abs(nearest), 31).astype(np.int64)


def reference_rotation(z):
    """Rotated rails from an independent table, rounded as specified."""
    b = np.arange(32)
    angle = 2 * np.pi * (b - 16) / 128
    c = np.floor(128 * np.cos(angle) + 0.5)
    s = np.floor(128 * np.sin(np.abs(angle)) + 0.5) * np.sign(b - 15.5)
    y_re = np.floor((z[..., 0, None] * c + z[..., 1, None] * s + 64) / 128).astype(np.int64)
    y_im = np.floor((z[..., 1, None] * c - z[..., 0, None] * s + 64) / 128).astype(np.int64)
    return y_re, y_im


def test_rotated_rails_fit_nine_bits():
    rails = np.arange(-128, 128)
    z = np.stack(np.meshgrid(rails, rails, indexing="ij"), axis=-1).reshape(-1, 2)
    y_re, y_im = reference_rotation(z)
    assert max(np.abs(y_re).max(), np.abs(y_im).max()) <= 182


@pytest.mark.parametrize("fmt", FORMATS)
def test_search_distances_against_nearest_level(fmt):
    rng = np.random.default_rng(fmt)
    corners = np.array([[-128, -128], [-128, 127], [127, -128], [127, 127]])
    z = np.concatenate([corners, rng.integers(-128, 128, size=(3000, 2))]).reshape(1, -1, 2)
    d = search_distances(4 * z, fmt)
    assert d.min() >= 0 and d.max() < 1 << 11
    y_re, y_im = reference_rotation(z)
    expect = rail_distance_reference(y_re, fmt) ** 2 + rail_distance_reference(y_im, fmt) ** 2
    assert np.array_equal(d, expect)


def test_rotated_corner_is_not_clipped():
    corner = np.array([[[0, 276]]])
    assert search_distances(corner, FMT_64QAM)[0, 0, 0] == 0
    assert np.array_equal(search_distances(np.array([[[511, -512]]]), FMT_QPSK),
                          search_distances(np.array([[[508, -512]]]), FMT_QPSK))


def test_search_tie_takes_smallest_phase():
    window = np.zeros((2, 3, 32), dtype=np.int64)
    window[0, 1, 20] = -1
    window[1, 2, 5:] = -7
    e = search_estimate(window)
    assert e[0].tolist() == [-8192, 4 * 512, -8192]
    assert e[1].tolist() == [-8192, -8192, -11 * 512]


def decided_right(dec, sent, levels):
    """Symbols decided right after the best quarter turn of each polarization."""
    right = []
    for pol in range(2):
        index = np.stack([dec[pol] & 7, dec[pol] >> 3], axis=-1)
        counts = []
        for _ in range(4):
            counts.append(int(np.sum(np.all(index == sent[pol], axis=-1))))
            index = np.stack([index[..., 1], levels - 1 - index[..., 0]], axis=-1)
        right.append(max(counts))
    return min(right)


def run_cpr(sizes, cfg, stimulus, cfg_at=None):
    cpr = Cpr(sizes)
    outputs = []
    for step in stimulus.steps + [None] * sizes.lat_cpr:
        seq = step.sb.seq if step is not None else None
        outputs.append(cpr.step(step, cfg_at(seq) if cfg_at else cfg))
    return [out for out in outputs if out is not None and out.live]


@pytest.mark.parametrize("fmt", (FMT_16QAM, FMT_64QAM))
def test_search_recovers_a_static_phase(fmt):
    sizes = build("reduced")
    cfg = replace(Config(), fmt=fmt, cpr_window=32)
    stimulus = cpr_stimulus(sizes, fmt, blocks=40, ebn0_db=30.0, linewidth=0.0, seed=3, phase=0.2)
    outputs = run_cpr(sizes, cfg, stimulus)
    assert len(outputs) == 40

    dec = np.concatenate([o.dec for o in outputs], axis=1)
    assert decided_right(dec, stimulus.sent_index, GRID[fmt][0]) == dec.shape[1]


def test_search_for_qpsk_only_when_enabled():
    sizes = build("reduced")
    stimulus = cpr_stimulus(sizes, FMT_QPSK, blocks=30, ebn0_db=12.0, linewidth=0.0, seed=5, phase=0.3)
    plain = run_cpr(sizes, Config(), stimulus)
    search = run_cpr(sizes, replace(Config(), cpr_bps=1), stimulus)
    thetas = [np.concatenate([o.theta for o in outs], axis=1) for outs in (plain, search)]
    assert not np.array_equal(thetas[0], thetas[1])
    assert np.all(thetas[1] % 512 == 0)


def test_estimator_change_keeps_unwrap_and_windows():
    sizes = build("reduced")
    stimulus = cpr_stimulus(sizes, FMT_16QAM, blocks=60, ebn0_db=25.0, linewidth=0.0, seed=7, phase=0.1)
    switch = 40
    qpsk_first = replace(Config(), fmt=FMT_QPSK)
    qam = replace(Config(), fmt=FMT_16QAM)
    mixed = run_cpr(sizes, None, stimulus, lambda seq: qam if seq is not None and seq >= switch else qpsk_first)
    alone = run_cpr(sizes, qam, stimulus)
    # Windows reach half a window back, into distances formed on the QPSK grid
    settled = switch + 16 // sizes.symbols
    after = [k for k, o in enumerate(mixed) if o.sb.seq >= settled]
    assert after
    for k in after:
        # The quadrant may differ, the phase modulo a quarter turn may not
        assert np.array_equal(mixed[k].theta % 16384, alone[k].theta % 16384)


def test_format_change_decides_both_grids():
    sizes = build("reduced")
    switch = 40
    stimulus = cpr_stimulus(sizes, FMT_64QAM, blocks=80, ebn0_db=30.0, linewidth=0.0, seed=8, phase=0.05,
                            switch=(switch, FMT_16QAM))
    before = replace(Config(), fmt=FMT_64QAM)
    after = replace(Config(), fmt=FMT_16QAM, cpr_window=16)
    outputs = run_cpr(sizes, None, stimulus, lambda seq: after if seq is not None and seq >= switch else before)
    settled = switch + 16 // sizes.symbols
    for fmt, keep in ((FMT_64QAM, lambda seq: seq < switch - 8), (FMT_16QAM, lambda seq: seq >= settled)):
        chosen = [o for o in outputs if keep(o.sb.seq)]
        dec = np.concatenate([o.dec for o in chosen], axis=1)
        lanes = np.concatenate([o.sb.seq * sizes.symbols + np.arange(sizes.symbols) for o in chosen])
        assert decided_right(dec, stimulus.sent_index[:, lanes], GRID[fmt][0]) == len(lanes)


# =============================================================================
# dl_err modes
# =============================================================================
def test_ring_thresholds_and_nearest_ring():
    assert RING_THRESHOLD[FMT_16QAM] == (269, 702)
    assert RING_THRESHOLD[FMT_64QAM] == (64, 168, 266, 365, 508, 658, 802, 1044)
    for fmt in (FMT_16QAM, FMT_64QAM):
        radii = np.array(RING_RADIUS[fmt])
        q = np.arange(0, 4096)
        chosen = ring_radius(q, fmt)
        nearest = radii[np.argmin(np.abs(np.sqrt(q)[:, None] - np.sqrt(radii)[None, :]), axis=1)]
        # Only the values next to a threshold can differ, by the rounding up
        differ = np.nonzero(chosen != nearest)[0]
        assert all(min(abs(q[i] - t) for t in RING_THRESHOLD[fmt]) <= 1 for i in differ)


@pytest.mark.parametrize("fmt", (FMT_16QAM, FMT_64QAM))
def test_rde_and_dd_vanish_on_the_grid(fmt):
    values = np.array(LEVELS[fmt])
    r = np.stack(np.meshgrid(values, values, indexing="ij"), axis=-1).reshape(1, -1, 2)
    dec = decision_code(r, fmt)
    cfg = replace(Config(), fmt=fmt)
    assert not np.any(mode_vector(ERR_DD, r, dec, cfg))
    # The integer levels miss the rounded rings by at most 5 units of 64 LSB^2
    q = (r[..., 0] ** 2 + r[..., 1] ** 2) >> 6
    assert np.all(np.abs(q - ring_radius(q, fmt)) <= 5)
    assert np.array_equal(mode_vector(ERR_RDE, r, dec, cfg), r * (q - ring_radius(q, fmt))[..., None])


def test_dd_error_is_the_offset_at_zero_phase():
    cfg = replace(Config(), fmt=FMT_16QAM)
    r = np.array([[[70, -60], [-300, 5], [200, 190]]])
    dec = decision_code(r, FMT_16QAM)
    e = rotate_back(mode_vector(ERR_DD, r, dec, cfg), np.zeros((1, 3), dtype=np.int64))
    # Half of r - d, rounded: (13, -3), (-128, -52), (28, 18) from the levels 57 and 172
    assert e.tolist() == [[[7, -1], [-64, -26], [14, 9]]]


def test_known_symbols_take_the_reference_point_and_ring():
    cfg = replace(Config(), fmt=FMT_64QAM)
    r = np.array([[[140, -120], [-200, 3], [181, 181]]])
    dec = decision_code(r, FMT_64QAM)
    marks = np.array([[MARK_PILOT, MARK_HEADER, MARK_DATA]])
    dd = mode_vector(ERR_DD, r, dec, cfg, mark=marks)
    assert (dd // 512).tolist() == [[[12, 8], [-72, -125], [-15, -15]]]
    rde = mode_vector(ERR_RDE, r, dec, cfg, mark=marks)
    q = (r[..., 0] ** 2 + r[..., 1] ** 2) >> 6
    assert np.array_equal(rde[0, :2], r[0, :2] * (q[0, :2] - 512)[:, None])
    assert np.array_equal(rde[0, 2], r[0, 2] * (q[0, 2] - 1195 if q[0, 2] >= 1044 else q[0, 2] - 902))
    # QPSK is unchanged by the marks
    qpsk = replace(Config(), fmt=FMT_QPSK)
    dec = decision_code(r, FMT_QPSK)
    for mode in (ERR_DD, ERR_RDE, ERR_CMA):
        assert np.array_equal(mode_vector(mode, r, dec, qpsk, mark=marks), mode_vector(mode, r, dec, qpsk))


def test_mode_choice_and_override():
    cfg = Config()
    assert block_mode(cfg, ERR_DD) == ERR_DD
    assert block_mode(cfg, 3) == ERR_CMA
    forced = replace(cfg, err_force=1, err_mode=ERR_RDE)
    assert block_mode(forced, ERR_DD) == ERR_RDE
    assert block_mode(replace(forced, err_mode=3), ERR_DD) == ERR_CMA


def test_err_mode_follows_the_block():
    sizes = build("reduced")
    err = Err(sizes)
    cfg = replace(Config(), fmt=FMT_16QAM)
    r = np.full((2, sizes.symbols, 2), 60, dtype=np.int64)
    block = SimpleNamespace(sb=Block(5), r=r, dec=decision_code(r, FMT_16QAM),
                            theta=np.zeros((2, sizes.symbols), dtype=np.int64))
    seen = [err.step(block, 1, cfg, mode) for mode in (ERR_CMA, ERR_RDE, ERR_DD)]
    seen += [err.step(None, 1, cfg) for _ in range(6)]
    es = [s[2][0, 0].tolist() for s in seen if s is not None]
    assert len(es) == 3
    assert es[2] == [2, 2]
    assert es[0] != es[1]


# =============================================================================
# Acquisition sequence
# =============================================================================
# With no block on cpr the first separation decision finds the outputs
# separated, and ACQ_CMA ends in the step after it
CMA_STAY = SEP_WINDOW + 4


def walk_states(fmt, steps=60 + CMA_STAY):
    sizes = build("reduced")
    cfg = replace(Config(), fmt=fmt, dwell=(2, 2, 2, 2, 2, 2, 0), timeout=(0,) * 7, ted_lock_thresh=255,
                  rde_window=0)
    mon = Mon(sizes, cfg)
    visited = []
    for seq in range(steps):
        sb = Block(seq)
        frm = SimpleNamespace(sb=sb, valid=False)
        ctl = mon.step(frm, 1, 1, cfg)
        if not visited or visited[-1][0] != ctl.state:
            visited.append((ctl.state, ctl.err_mode))
    return visited


def test_qam_sequence_and_error_modes():
    assert walk_states(FMT_64QAM) == [
        (ACQ_AGC, ERR_CMA), (ACQ_TIMING, ERR_CMA), (ACQ_CMA, ERR_CMA), (ACQ_RDE, ERR_RDE), (ACQ_FRAME, ERR_RDE),
        (ACQ_FOE_DA, ERR_RDE), (ACQ_TRACK, ERR_DD)]


def test_qpsk_sequence_keeps_cma():
    assert walk_states(FMT_QPSK) == [
        (ACQ_AGC, ERR_CMA), (ACQ_TIMING, ERR_CMA), (ACQ_CMA, ERR_CMA), (ACQ_FRAME, ERR_CMA),
        (ACQ_TRACK, ERR_CMA)]


# =============================================================================
# Floating-point reference
# =============================================================================
@pytest.mark.parametrize("fmt", ("16qam", "64qam"))
def test_float_search_agrees_with_the_bit_true_search(fmt):
    const, _, _, received, phase = symbol_channel(fmt, 1024, 25.0, 0.0, np.random.default_rng(4), start=0.3)
    _, float_phase = bps(received, const, 32)
    _, fixed_phase = fixed_bps(received, const, fmt, 32, "reduced")
    step = 2 * np.pi / 128
    for estimate in (float_phase, fixed_phase):
        error = np.angle(np.exp(4j * (estimate - phase))) / 4
        assert np.max(np.abs(error[:, 64:-64])) <= step


@pytest.mark.parametrize("fmt,mode", [("16qam", ERR_RDE), ("64qam", ERR_RDE), ("16qam", ERR_DD), ("64qam", ERR_DD)])
def test_float_errors_follow_the_bit_true_errors(fmt, mode):
    code = {"16qam": FMT_16QAM, "64qam": FMT_64QAM}[fmt]
    const, _, _, received, _ = symbol_channel(fmt, 2000, 15.0, 0.0, np.random.default_rng(6), start=0.0)
    gain = GRID[code][1] / const.scale
    r = np.floor(np.stack([received.real, received.imag], axis=-1) * gain + 0.5).astype(np.int64)
    theta = np.random.default_rng(7).integers(0, 65536, size=r.shape[:2])
    cfg = replace(Config(), fmt=code)
    fixed = rotate_back(mode_vector(mode, r, decision_code(r, code), cfg), theta)
    seen = fixed[..., 0] + 1j * fixed[..., 1]

    # Same error in LSB of e: r^3 / 2^16 for the modulus, (r - d)/2 for DD
    z = (r[..., 0] + 1j * r[..., 1]) / gain
    angle = 2 * np.pi * theta / 65536
    if mode == ERR_RDE:
        expect = rde_error(z, const, angle) * gain ** 3 / 65536
    else:
        expect = dd_error(z, const, angle) * gain / 2
    inside = np.maximum(np.abs(seen.real), np.abs(seen.imag)) < 127
    miss = np.abs(seen - expect) > 1 + 0.03 * np.abs(expect)
    assert inside.mean() > 0.95
    assert miss[inside].mean() < 0.01


@pytest.mark.parametrize("name,window", [("reduced", 8), ("reduced", 64), ("full", 64)])
def test_search_windows_equal_direct_sums_across_blocks(name, window):
    sizes = build(name)
    blocks = 12 if name == "full" else 60
    stimulus = cpr_stimulus(sizes, FMT_64QAM, blocks=blocks, ebn0_db=14.0, linewidth=1e-4, seed=9, fill=3)
    cfg = replace(Config(), fmt=FMT_64QAM, cpr_window=window)
    outputs = run_cpr(sizes, cfg, stimulus)

    # Whole stream at once, the void fill and the symbols after the end adding nothing
    live = [s for s in stimulus.steps if s is not None]
    distances = np.concatenate([search_distances(s.data, FMT_64QAM) for s in live], axis=1)
    lead = 3 * sizes.symbols
    padded = np.concatenate([np.zeros((2, lead + 32, 32), dtype=np.int64), distances,
                             np.zeros((2, 32, 32), dtype=np.int64)], axis=1)
    half = window // 2
    raw = {}
    for s in live:
        n = lead + 32 + s.seq * sizes.symbols + np.arange(sizes.symbols)
        sums = np.stack([padded[:, k - half:k + half].sum(axis=1) for k in n], axis=1)
        raw[s.seq] = search_estimate(sums)
    assert [o.sb.seq for o in outputs] == sorted(raw)

    # Unwrap over the live blocks only
    e_prev = np.zeros(2, dtype=np.int64)
    k = np.zeros(2, dtype=np.int64)
    for out in outputs:
        e = raw[out.sb.seq]
        for lane in range(sizes.symbols):
            g = e[:, lane] - e_prev
            k = (k - (g >= 8192) + (g < -8192)) % 4
            e_prev = e[:, lane]
            assert np.array_equal(out.theta[:, lane], (e[:, lane] + 16384 * k) % 65536)


def test_format_change_in_tracking_changes_error_mode_only():
    sizes = build("reduced")
    qpsk = replace(Config(), fmt=FMT_QPSK, dwell=(2, 2, 2, 2, 2, 2, 0), timeout=(0,) * 7, ted_lock_thresh=255)
    qam = replace(qpsk, fmt=FMT_64QAM)
    mon = Mon(sizes, qpsk)
    seen = []
    for seq in range(40 + CMA_STAY):
        cfg = qam if seq >= 30 + CMA_STAY else qpsk
        ctl = mon.step(SimpleNamespace(sb=Block(seq), valid=False), 1, 1, cfg)
        seen.append((ctl.state, ctl.err_mode))
    assert seen[29 + CMA_STAY] == (ACQ_TRACK, ERR_CMA)
    assert seen[30 + CMA_STAY:] == [(ACQ_TRACK, ERR_DD)] * 10


def test_search_write_goes_ahead_of_the_bank_write(tmp_path):
    (tmp_path / "input.txt").write_text("G\nW 880 00000000 f\nG\nG\nW 07c 00000001 f\nG\nI 00\n")
    add_search_write(str(tmp_path))
    lines = (tmp_path / "input.txt").read_text().split("\n")
    assert lines[4:8] == ["W 074 00000120 f", "G", "G", "W 07c 00000001 f"]


def test_rde_lock_waits_for_a_window_below_the_threshold():
    sizes = build("reduced")
    cfg = replace(Config(), fmt=FMT_16QAM, dwell=(1, 1, 1, 1, 1, 1, 0), timeout=(0,) * 7, ted_lock_thresh=255,
                  rde_window=2, rde_thresh=20)
    mon = Mon(sizes, cfg)
    states = []
    for seq in range(40 + CMA_STAY):
        # |e.re| + |e.im| of 10 per symbol for 20 steps of ACQ_RDE, 5 after
        e = np.full((2, sizes.symbols, 2), 5 if seq < 20 + CMA_STAY else 2)
        e[..., 1] = -5 if seq < 20 + CMA_STAY else -3
        ctl = mon.step(SimpleNamespace(sb=Block(seq), valid=False), 1, 1, cfg, (seq, True, e))
        states.append(ctl.state)
    entry = states.index(ACQ_RDE)
    assert mon.window_mean == 5
    # Thresholds of 20 pass the first window closed in the state: levels enter
    # two steps late, four levels close a window, and the test sees it a step later
    assert states.index(ACQ_FRAME) == entry + 5
    cfg = replace(cfg, rde_thresh=9)
    mon = Mon(sizes, cfg)
    states = []
    for seq in range(40 + CMA_STAY):
        e = np.full((2, sizes.symbols, 2), 5 if seq < 20 + CMA_STAY else 2)
        e[..., 1] = -5 if seq < 20 + CMA_STAY else -3
        states.append(mon.step(SimpleNamespace(sb=Block(seq), valid=False), 1, 1, cfg, (seq, True, e)).state)
    assert states.index(ACQ_FRAME) > 20 + CMA_STAY


def test_foe_da_lock_needs_the_load_and_a_small_pilot_error():
    sizes = build("reduced")
    cfg = replace(Config(), fmt=FMT_64QAM, dwell=(1, 1, 1, 1, 1, 1, 0), timeout=(0,) * 7, ted_lock_thresh=255,
                  rde_window=0, da_bound=100)
    mon = Mon(sizes, cfg)
    states = []
    for seq in range(30 + CMA_STAY):
        step = seq - CMA_STAY
        loaded, perr = (0, 0) if step < 10 else ((1, 500) if step < 20 else (1, 100))
        states.append(mon.step(SimpleNamespace(sb=Block(seq), valid=False), 1, 1, cfg, None, loaded, perr).state)
    assert ACQ_FOE_DA in states
    assert states.index(ACQ_TRACK) == 20 + CMA_STAY


def test_rde_window_made_smaller_closes_at_the_next_step():
    sizes = build("reduced")
    wide = replace(Config(), fmt=FMT_16QAM, dwell=(1, 1, 1, 1, 1, 1, 0), timeout=(0,) * 7, ted_lock_thresh=255,
                   rde_window=3, rde_thresh=0)
    narrow = replace(wide, rde_window=2)
    mon = Mon(sizes, wide)
    e = np.full((2, sizes.symbols, 2), 5)
    e[..., 1] = -5
    cfg = wide
    for seq in range(40 + CMA_STAY):
        if mon.state == ACQ_RDE and mon.window_count == 5:
            cfg = narrow
            break
        mon.step(SimpleNamespace(sb=Block(seq), valid=False), 1, 1, cfg, (seq, True, e))
    assert cfg is narrow and not mon.window_closed
    mon.step(SimpleNamespace(sb=Block(seq), valid=False), 1, 1, cfg, (seq, True, e))
    # Six levels of 80 over 2^(2 + 3) closes the window with a mean of 15
    assert mon.window_closed and mon.window_count == 0
    assert mon.window_mean == (6 * 80) >> 5
