# =============================================================================
# test_sing.py : singularity guard of the dl_grad model against its formulas
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from dl_model.config import Config
from dl_model.grad import Grad, sing_low, sing_mirror, sing_reference
from dl_model.interp import SHIFT_DROP, SHIFT_NONE
from dl_model.params import SEQ_MOD, build

SIZES = build("reduced")
CENTRE = SIZES.max_taps // 2
D = SIZES.upd_delay


# -----------------------------------------------------------------------------
# Reference arithmetic, written with complex numbers
# -----------------------------------------------------------------------------
def as_complex(bank):
    return bank[..., 0].astype(np.int64) + 1j * bank[..., 1].astype(np.int64)


def reference_low(bank, thresh, low, high):
    h = as_complex(bank)[:, :, low:high + 1].sum(axis=2)
    det = h[0, 0] * h[1, 1] - h[0, 1] * h[1, 0]
    power = (np.abs(h) ** 2).sum()
    return 256 * (abs(det.real) + abs(det.imag)) < thresh * power


def reference_mirror(bank, reference, low, high):
    h = as_complex(bank)
    yy = np.zeros(SIZES.max_taps, dtype=complex)
    yx = np.zeros(SIZES.max_taps, dtype=complex)
    for m in range(low, high + 1):
        k = 2 * reference - m
        if low <= k <= high:
            yy[m] = np.conj(h[0, 0, k])
            yx[m] = -np.conj(h[0, 1, k])
    rows = np.stack([np.stack([yx.real, yx.imag], -1), np.stack([yy.real, yy.imag], -1)])
    return np.minimum(rows, 511).astype(np.int64)


def random_bank(rng, scale=200):
    return rng.integers(-scale, scale + 1, size=(2, 2, SIZES.max_taps, 2)).astype(np.int64)


# -----------------------------------------------------------------------------
# Determinant test, reference tap and mirror
# -----------------------------------------------------------------------------
def test_low_on_unitary_singular_and_zero_banks():
    bank = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    assert not sing_low(bank, 8, SIZES.max_taps, 255)
    bank[0, 0, CENTRE, 0] = 256
    bank[1, 1, CENTRE, 0] = 256
    for thresh in (1, 16, 128):
        assert not sing_low(bank, 8, SIZES.max_taps, thresh)
    bank[1] = bank[0]
    assert sing_low(bank, 8, SIZES.max_taps, 1)
    assert not sing_low(bank, 8, SIZES.max_taps, 0)


def test_low_matches_the_formula():
    rng = np.random.default_rng(5)
    for _ in range(400):
        bank = random_bank(rng, int(rng.integers(1, 512)))
        if rng.integers(0, 2):
            bank[1] = bank[0] + rng.integers(-3, 4, size=bank[0].shape)
        thresh = int(rng.integers(0, 256))
        assert sing_low(bank, 8, SIZES.max_taps, thresh) == reference_low(bank, thresh, 0, 7)


def test_reference_tap_is_on_time_and_lowest_on_a_tie():
    bank = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    bank[0, 0, CENTRE + 1, 0] = 300
    bank[0, 1, CENTRE - 2, 1] = 100
    bank[0, 0, CENTRE + 2, 0] = 100
    assert sing_reference(bank, 8, SIZES.max_taps) == CENTRE - 2
    bank[0, 0, CENTRE, 0] = 101
    assert sing_reference(bank, 8, SIZES.max_taps) == CENTRE
    assert sing_reference(np.zeros_like(bank), 8, SIZES.max_taps) == 0


def test_mirror_matches_the_formula_with_saturation():
    rng = np.random.default_rng(9)
    for _ in range(200):
        bank = random_bank(rng, 512)
        bank[bank > 511] = 511
        bank[0, :, int(rng.integers(0, 8)), int(rng.integers(0, 2))] = -512
        reference = int(rng.integers(0, 4)) * 2
        assert np.array_equal(sing_mirror(bank, reference, 8, SIZES.max_taps),
                              reference_mirror(bank, reference, 0, 7))


# -----------------------------------------------------------------------------
# Schedule of one rebuild in the dl_grad model
# -----------------------------------------------------------------------------
class Tap:
    def __init__(self):
        self.load_pending = False
        self.load_target = 0
        self.load_taps = None


def singular_taps():
    taps = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    taps[0, 0, CENTRE, :] = (180, 40)
    taps[0, 0, CENTRE - 2, :] = (-20, 12)
    taps[0, 1, CENTRE, :] = (-90, 60)
    taps[0, 1, CENTRE + 1, :] = (7, -5)
    taps[1] = taps[0]
    return taps


def block(seq, shift=SHIFT_NONE):
    return SimpleNamespace(seq=seq, live=1, shift=shift, shift_taps=int(shift != SHIFT_NONE),
                           dropped=np.zeros((2, 2, 2), dtype=np.int64))


def run(steps, load_at, extra=None, freeze_block=None, errors=False):
    """Step the model from reset. extra(q, tap) may add meetings per step.

    Returns per step the presented (tag, bank), the event flag and the
    Y accumulators after the step."""
    cfg = replace(Config(), sing_en=1, sing_thresh=16, mu_shift=16)
    frozen = replace(cfg, eq_freeze=1)
    grad = Grad(SIZES, D)
    grad.default_cfg = cfg
    rng = np.random.default_rng(3)
    tap = Tap()
    tap.load_pending = True
    tap.load_target = load_at
    tap.load_taps = singular_taps()
    out = []
    for q in range(steps):
        data = rng.integers(-3, 4, size=(2, SIZES.lanes, 2)) if errors else np.zeros((2, SIZES.lanes, 2))
        n = (q - (D - SIZES.lat_grad)) % SEQ_MOD
        e = rng.integers(-3, 4, size=(2, SIZES.symbols, 2)) if errors else np.zeros((2, SIZES.symbols, 2))
        err_in = (n, errors and q > 80, e)
        sb = block(q)
        eq_init = 1 if q == 0 else 0
        if extra is not None:
            sb, eq_init = extra(q, tap, sb, eq_init)
        coef = grad.step(q, data.astype(np.int64), sb, err_in, eq_init, tap,
                         lambda b: frozen if b == freeze_block else cfg)
        if grad.load_done:
            tap.load_pending = False
        out.append((coef, grad.sing_event, grad.acc[1].copy(), grad.acc[0].copy()))
    return out


LOAD = 150
REBUILD = LOAD + 13


def test_rebuild_lands_at_the_named_block():
    out = run(REBUILD + 40, LOAD)
    events = [q for q, step in enumerate(out) if step[1]]
    assert events == [REBUILD - 1]
    tag, bank = out[REBUILD - 1][0]
    assert tag == REBUILD
    before = out[REBUILD - 2][0][1]
    assert np.array_equal(bank[0], before[0])
    assert np.array_equal(before[1], before[0])
    expected = reference_mirror(before, CENTRE, 0, 7)
    assert np.array_equal(bank[1], expected)
    assert not sing_low(bank, 8, SIZES.max_taps, 16)


def test_no_rebuild_while_disabled():
    cfg_off = replace(Config(), sing_en=0)
    grad = Grad(SIZES, D)
    grad.default_cfg = cfg_off
    tap = Tap()
    tap.load_pending = True
    tap.load_target = LOAD
    tap.load_taps = singular_taps()
    for q in range(REBUILD + 40):
        grad.step(q, np.zeros((2, SIZES.lanes, 2), dtype=np.int64), block(q), None, int(q == 0), tap,
                  lambda b: cfg_off)
        assert not grad.sing_event


def test_load_at_the_rebuild_block_cancels_and_a_later_decision_rebuilds():
    def second_load(q, tap, sb, eq_init):
        if q == LOAD + 1:
            tap.load_pending = True
            tap.load_target = REBUILD
        return sb, eq_init

    out = run(REBUILD + D + 40, LOAD, extra=second_load)
    events = [q for q, step in enumerate(out) if step[1]]
    assert out[REBUILD - 1][0][0] == REBUILD
    assert np.array_equal(out[REBUILD - 1][0][1], singular_taps())
    assert events == [REBUILD + D + 12]


@pytest.mark.parametrize("meeting", ["eq_init", "landing", "freeze"])
def test_meetings_cancel_the_rebuild(meeting):
    def meet(q, tap, sb, eq_init):
        if q == REBUILD - 1 and meeting == "eq_init":
            eq_init = 1
        if q == REBUILD - 1 and meeting == "landing":
            sb = block(q, SHIFT_DROP)
        return sb, eq_init

    freeze_block = REBUILD - D if meeting == "freeze" else None
    out = run(REBUILD + 4, LOAD, extra=meet, freeze_block=freeze_block)
    assert not any(step[1] for step in out)
    tag, bank = out[REBUILD - 1][0]
    before = out[REBUILD - 2][0][1]
    if meeting == "freeze":
        assert np.array_equal(bank, before)
    if meeting == "eq_init":
        assert bank[1, 1, CENTRE, 0] == 256 and bank[1, 0].sum() == 0
    if meeting == "landing":
        assert np.array_equal(bank[:, :, 2:], before[:, :, :-2])


def test_landing_at_the_rebuild_block_is_no_meeting():
    def meet(q, tap, sb, eq_init):
        if q == REBUILD:
            sb = block(q, SHIFT_DROP)
        return sb, eq_init

    out = run(REBUILD + 4, LOAD, extra=meet)
    assert [q for q, step in enumerate(out) if step[1]] == [REBUILD - 1]
    rebuilt = out[REBUILD - 1][0][1]
    shifted = out[REBUILD][0][1]
    assert np.array_equal(shifted[:, :, 2:], rebuilt[:, :, :-2])


def test_y_rows_hold_for_the_updates_across_the_rebuild_block():
    out = run(REBUILD + D + 4, LOAD, errors=True)
    assert [q for q, step in enumerate(out) if step[1]] == [REBUILD - 1]
    y_after_rebuild = out[REBUILD - 1][2]
    for q in range(REBUILD, REBUILD + D - 1):
        assert np.array_equal(out[q][2], y_after_rebuild), q
    assert not np.array_equal(out[REBUILD + D - 1][2], y_after_rebuild)
    assert not np.array_equal(out[REBUILD + D - 2][3], out[REBUILD - 1][3])


# -----------------------------------------------------------------------------
# Tap loads in the first D steps after reset
# -----------------------------------------------------------------------------
def no_init(q, tap, sb, eq_init):
    return sb, 0


@pytest.mark.parametrize("target", [1, 2, D // 2, D, D + 1])
def test_early_load_is_presented_for_its_target(target):
    out = run(D + 8, target, extra=no_init)
    presented = [q for q, step in enumerate(out) if step[0] is not None and q < D]
    assert presented == ([target - 1] if target <= D else [])
    tag, bank = out[target - 1][0]
    assert tag == target and np.array_equal(bank, singular_taps())
    # The bank of the load is kept and presented from step D + 1 on
    assert out[D][0][0] == D + 1 and np.array_equal(out[D][0][1], singular_taps())


def test_no_early_load_on_a_void_block():
    def void_first(q, tap, sb, eq_init):
        return (replace_live(sb, 0) if q < 3 else sb), 0

    out = run(D + 8, 3, extra=void_first)
    assert all(step[0] is None for step in out[:D])
    assert not np.array_equal(out[D][0][1], singular_taps())


def replace_live(sb, live):
    return SimpleNamespace(**{**vars(sb), "live": live})


def test_guard_counts_only_banks_from_step_d_plus_one():
    # The singular bank loaded at block 1 is first evaluated as tag D + 1
    # in step D + 9, and the fourth count decides the rebuild
    out = run(D + 40, 1, extra=no_init)
    events = [q for q, step in enumerate(out) if step[1]]
    assert events and events[0] >= D + 1 + 8 + 3
