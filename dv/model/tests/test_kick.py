# =============================================================================
# test_kick.py : equalizer kicks in ACQ_CMA against their formulas
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from dl_model.config import Config
from dl_model.grad import KICK_CPLX, KICK_NONE, KICK_REAL, Grad, kick_rows
from dl_model.interp import SHIFT_DROP, SHIFT_NONE
from dl_model.mon import ACQ_AGC, ACQ_CMA, ACQ_RDE, Mon
from dl_model.params import SEQ_MOD, build

SIZES = build("reduced")
CENTRE = SIZES.max_taps // 2
D = SIZES.upd_delay
LIMIT = (1 << 23) - 1


# -----------------------------------------------------------------------------
# Reference arithmetic, written with complex Python integers
# -----------------------------------------------------------------------------
def quarter(value):
    return complex(int(value.real) >> 2, int(value.imag) >> 2)


def clip(value):
    return complex(min(max(int(value.real), -LIMIT - 1), LIMIT), min(max(int(value.imag), -LIMIT - 1), LIMIT))


def reference_kick(acc, kick):
    out = np.zeros_like(acc)
    turn = -1 if kick == KICK_REAL else 1j
    mix = 1 if kick == KICK_REAL else 1j
    for j in range(2):
        for m in range(acc.shape[2]):
            x = complex(int(acc[0, j, m, 0]), int(acc[0, j, m, 1]))
            y = complex(int(acc[1, j, m, 0]), int(acc[1, j, m, 1]))
            new_x = clip(x + turn * quarter(y))
            new_y = clip(y + mix * quarter(x))
            out[0, j, m] = (int(new_x.real), int(new_x.imag))
            out[1, j, m] = (int(new_y.real), int(new_y.imag))
    return out


def spike():
    acc = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    acc[0, 0, CENTRE, 0] = 1 << 22
    acc[1, 1, CENTRE, 0] = 1 << 22
    return acc


# -----------------------------------------------------------------------------
# Row mix
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("kick", [KICK_REAL, KICK_CPLX])
def test_kick_matches_the_formula_with_saturation(kick):
    rng = np.random.default_rng(11 + kick)
    for _ in range(200):
        acc = rng.integers(-(1 << 23), 1 << 23, size=(2, 2, SIZES.max_taps, 2)).astype(np.int64)
        acc[:, :, int(rng.integers(0, SIZES.max_taps)), int(rng.integers(0, 2))] = -(1 << 23)
        assert np.array_equal(kick_rows(acc, kick), reference_kick(acc, kick))


def test_kicks_of_the_centre_spike():
    real = kick_rows(spike(), KICK_REAL)
    assert real[0, 0, CENTRE, 0] == 1 << 22 and real[1, 1, CENTRE, 0] == 1 << 22
    assert real[0, 1, CENTRE, 0] == -(1 << 20) and real[1, 0, CENTRE, 0] == 1 << 20
    assert np.count_nonzero(real) == 4
    cplx = kick_rows(spike(), KICK_CPLX)
    assert cplx[0, 1, CENTRE, 1] == 1 << 20 and cplx[1, 0, CENTRE, 1] == 1 << 20
    assert cplx[0, 0, CENTRE, 0] == 1 << 22 and cplx[1, 1, CENTRE, 0] == 1 << 22
    assert np.count_nonzero(cplx) == 4


def test_no_even_mix_stays_even_after_both_kicks():
    # Over the even mixes [1, -e^-jp; e^jp, 1]/sqrt2 with an output phase,
    # the larger row imbalance of K*J after the real and then also the
    # complex kick stays at or above the figure of the specification.
    real = np.array([[1, -0.25], [0.25, 1]])
    cplx = np.array([[1, 0.25j], [0.25j, 1]])
    worst = 1.0
    for phase in np.linspace(0, 2 * np.pi, 721):
        for turn in np.linspace(0, 2 * np.pi, 73):
            jones = np.array([[1, -np.exp(-1j * phase)], [np.exp(1j * phase), 1]]) / np.sqrt(2)
            jones = jones @ np.diag([1, np.exp(1j * turn)])
            largest = 0.0
            for g in (real @ jones, cplx @ real @ jones):
                power = np.abs(g) ** 2
                row = np.abs(power[:, 0] - power[:, 1]) / power.sum(axis=1)
                largest = max(largest, row.max())
            worst = min(worst, largest)
    assert worst >= 0.22


# -----------------------------------------------------------------------------
# Schedule in dl_grad
# -----------------------------------------------------------------------------
class Tap:
    def __init__(self):
        self.load_pending = False
        self.load_target = 0
        self.load_taps = None


def block(seq, shift=SHIFT_NONE):
    return SimpleNamespace(seq=seq, live=1, shift=shift, shift_taps=int(shift != SHIFT_NONE),
                           dropped=np.zeros((2, 2, 2), dtype=np.int64))


def run(steps, kicks, inits=(0,), shift_at=None, errors=True):
    cfg = replace(Config(), mu_shift=12)
    grad = Grad(SIZES, D)
    grad.default_cfg = cfg
    rng = np.random.default_rng(7)
    tap = Tap()
    accs = []
    for q in range(steps):
        data = rng.integers(-40, 41, size=(2, SIZES.lanes, 2)).astype(np.int64)
        n = (q - (D - SIZES.lat_grad)) % SEQ_MOD
        e = rng.integers(-40, 41, size=(2, SIZES.symbols, 2))
        err_in = (n, errors and q > D, e)
        sb = block(q, SHIFT_DROP if q == shift_at else SHIFT_NONE)
        grad.step(q, data, sb, err_in, int(q in inits), tap, lambda b: cfg, kicks.get(q, KICK_NONE))
        accs.append(grad.acc.copy())
    return accs


KICK_AT = 2 * D + 10


@pytest.mark.parametrize("kick", [KICK_REAL, KICK_CPLX])
def test_kick_replaces_the_update_of_its_step(kick):
    plain = run(KICK_AT + 4, {})
    kicked = run(KICK_AT + 4, {KICK_AT: kick})
    assert np.array_equal(plain[KICK_AT - 1], kicked[KICK_AT - 1])
    assert not np.array_equal(plain[KICK_AT], plain[KICK_AT - 1])
    assert np.array_equal(kicked[KICK_AT], kick_rows(plain[KICK_AT - 1], kick))


def test_centre_spike_wins_over_a_kick():
    kicked = run(KICK_AT + 2, {KICK_AT: KICK_REAL}, inits=(0, KICK_AT))
    assert np.array_equal(kicked[KICK_AT], spike())


def test_kick_wins_over_a_landing_block():
    plain = run(KICK_AT + 2, {}, errors=False)
    kicked = run(KICK_AT + 2, {KICK_AT: KICK_CPLX}, shift_at=KICK_AT, errors=False)
    assert np.array_equal(kicked[KICK_AT], kick_rows(plain[KICK_AT - 1], KICK_CPLX))


# -----------------------------------------------------------------------------
# Timing in dl_mon
# -----------------------------------------------------------------------------
def kicks_in_cma(dwell, timeout=0, fmt=1, steps=None):
    dwells = list(Config().dwell)
    timeouts = list(Config().timeout)
    dwells[ACQ_CMA] = dwell
    timeouts[ACQ_CMA] = timeout
    cfg = replace(Config(), dwell=tuple(dwells), timeout=tuple(timeouts), fmt=fmt)
    mon = Mon(SIZES, cfg)
    mon._enter(ACQ_CMA, 0)
    seen = []
    for n in range(1, (steps or dwell + 4) + 1):
        ctl = mon.step(None, 1, 0, cfg)
        if ctl.eq_kick != KICK_NONE:
            seen.append((n, ctl.eq_kick, mon.state))
        if mon.state != ACQ_CMA:
            return seen, n, mon.state
    return seen, None, mon.state


def test_kicks_follow_steps_of_an_eighth_and_a_quarter_of_the_dwell():
    seen, left, state = kicks_in_cma(1024)
    assert seen == [(128, KICK_REAL, ACQ_CMA), (256, KICK_CPLX, ACQ_CMA)]
    assert left == 1024 and state == ACQ_RDE


@pytest.mark.parametrize("dwell, expected", [(0, []), (3, []), (4, [(1, KICK_CPLX)]), (7, [(1, KICK_CPLX)]),
                                             (8, [(1, KICK_REAL), (2, KICK_CPLX)]),
                                             (1023, [(127, KICK_REAL), (255, KICK_CPLX)])])
def test_kicks_at_short_and_odd_dwells(dwell, expected):
    seen, _, _ = kicks_in_cma(dwell)
    assert [(n, kick) for n, kick, _ in seen] == expected


def test_kick_is_held_one_step_and_cleared():
    dwells = list(Config().dwell)
    dwells[ACQ_CMA] = 64
    cfg = replace(Config(), dwell=tuple(dwells), fmt=1)
    mon = Mon(SIZES, cfg)
    mon._enter(ACQ_CMA, 0)
    values = [mon.step(None, 1, 0, cfg).eq_kick for _ in range(20)]
    assert values == [KICK_NONE] * 7 + [KICK_REAL] + [KICK_NONE] * 7 + [KICK_CPLX] + [KICK_NONE] * 4


def test_no_kick_in_the_step_of_a_restart():
    seen, left, state = kicks_in_cma(1024, timeout=128)
    assert seen == [] and left == 128 and state == ACQ_AGC
    seen, left, state = kicks_in_cma(1024, timeout=256)
    assert seen == [(128, KICK_REAL, ACQ_CMA)] and left == 256 and state == ACQ_AGC
