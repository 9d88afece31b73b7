# =============================================================================
# test_kick.py : equalizer kicks in ACQ_CMA against their formulas
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from dl_model.config import Config
from dl_model.grad import KICK_CPLX, KICK_NONE, KICK_REAL, Grad, kick_rows, kick_test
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


# -----------------------------------------------------------------------------
# Kick test on the centre taps
# -----------------------------------------------------------------------------
def centre_bank(xx, xy, yx, yy):
    bank = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    for (i, j), tap in {(0, 0): xx, (0, 1): xy, (1, 0): yx, (1, 1): yy}.items():
        bank[i, j, CENTRE] = tap
    return bank


def test_kick_test_matches_the_formula():
    rng = np.random.default_rng(21)
    for _ in range(2000):
        bank = rng.integers(-512, 512, size=(2, 2, SIZES.max_taps, 2)).astype(np.int64)
        scale = int(rng.integers(1, 512))
        bank[0, 1, CENTRE] = rng.integers(-scale, scale + 1, size=2) // int(rng.integers(1, 64))
        bank[1, 0, CENTRE] = rng.integers(-scale, scale + 1, size=2) // int(rng.integers(1, 64))
        h = as_complex(bank[:, :, CENTRE])
        cross = abs(h[0, 1]) ** 2 + abs(h[1, 0]) ** 2
        direct = abs(h[0, 0]) ** 2 + abs(h[1, 1]) ** 2
        assert kick_test(bank, CENTRE) == (4096 * cross < direct, 8 * cross <= direct <= 32 * cross)


def as_complex(taps):
    return taps[..., 0].astype(np.int64) + 1j * taps[..., 1].astype(np.int64)


def test_kick_test_on_the_spike_and_the_kicked_spike():
    assert kick_test(centre_bank((256, 0), (0, 0), (0, 0), (256, 0)), CENTRE) == (True, False)
    kicked = kick_rows(spike(), KICK_REAL)
    bank = (kicked + (1 << 13)) >> 14
    assert kick_test(bank, CENTRE) == (False, True)
    assert kick_test(centre_bank((256, 0), (6, 0), (0, 0), (256, 0)), CENTRE) == (False, False)
    assert kick_test(centre_bank((256, 0), (5, 0), (0, 0), (256, 0)), CENTRE) == (True, False)
    assert kick_test(centre_bank((0, 0), (0, 0), (0, 0), (0, 0)), CENTRE) == (False, True)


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


def run(steps, kicks, inits=(0,), shift_at=None, errors=True, load=None):
    """Step the model from reset with errors of a small scale, so that the
    bank stays near the spike. Returns the accumulators and the kick carried
    out in each step."""
    cfg = replace(Config(), mu_shift=16)
    grad = Grad(SIZES, D)
    grad.default_cfg = cfg
    rng = np.random.default_rng(7)
    tap = Tap()
    if load is not None:
        tap.load_pending = True
        tap.load_target, tap.load_taps = load
    accs = []
    done = []
    for q in range(steps):
        data = rng.integers(-4, 5, size=(2, SIZES.lanes, 2)).astype(np.int64)
        n = (q - (D - SIZES.lat_grad)) % SEQ_MOD
        e = rng.integers(-4, 5, size=(2, SIZES.symbols, 2))
        err_in = (n, errors and q > D, e)
        sb = block(q, SHIFT_DROP if q == shift_at else SHIFT_NONE)
        grad.step(q, data, sb, err_in, int(q in inits), tap, lambda b: cfg, kicks.get(q, KICK_NONE))
        if grad.load_done:
            tap.load_pending = False
        accs.append(grad.acc.copy())
        done.append(grad.kick_done)
    return accs, done


KICK_AT = 2 * D + 10


def test_real_kick_of_the_spike_replaces_the_update_of_its_step():
    plain, _ = run(KICK_AT + 4, {})
    kicked, done = run(KICK_AT + 4, {KICK_AT: KICK_REAL})
    assert np.array_equal(plain[KICK_AT - 1], kicked[KICK_AT - 1])
    assert not np.array_equal(plain[KICK_AT], plain[KICK_AT - 1])
    assert np.array_equal(kicked[KICK_AT], kick_rows(plain[KICK_AT - 1], KICK_REAL))
    assert done[KICK_AT] == KICK_REAL and done.count(KICK_NONE) == len(done) - 1


def test_complex_kick_needs_a_real_kick_since_the_spike():
    _, done = run(KICK_AT + 4, {KICK_AT: KICK_CPLX})
    assert done[KICK_AT] == KICK_NONE
    both, done = run(KICK_AT + 20, {KICK_AT: KICK_REAL, KICK_AT + 10: KICK_CPLX})
    assert done[KICK_AT] == KICK_REAL and done[KICK_AT + 10] == KICK_CPLX
    assert np.array_equal(both[KICK_AT + 10], kick_rows(both[KICK_AT + 9], KICK_CPLX))
    _, done = run(KICK_AT + 20, {KICK_AT: KICK_REAL, KICK_AT + 10: KICK_CPLX}, inits=(0, KICK_AT + 5))
    assert done[KICK_AT] == KICK_REAL and done[KICK_AT + 10] == KICK_NONE


def test_kick_test_reads_the_bank_of_three_steps_back():
    # The real kick at KICK_AT leaves the spike. A second real request is
    # still granted up to three steps later, from banks before the kick.
    for later, expected in ((1, KICK_REAL), (3, KICK_REAL), (4, KICK_NONE)):
        _, done = run(KICK_AT + 8, {KICK_AT: KICK_REAL, KICK_AT + later: KICK_REAL})
        assert done[KICK_AT + later] == expected, later
    for later, expected in ((3, KICK_NONE), (4, KICK_CPLX)):
        _, done = run(KICK_AT + 8, {KICK_AT: KICK_REAL, KICK_AT + later: KICK_CPLX})
        assert done[KICK_AT + later] == expected, later


def test_no_kick_of_a_bank_that_has_left_the_spike():
    mixed = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    mixed[0, 0, CENTRE, 0] = mixed[1, 1, CENTRE, 0] = 250
    mixed[0, 1, CENTRE, 0], mixed[1, 0, CENTRE, 0] = -40, 40
    accs, done = run(KICK_AT + 4, {KICK_AT: KICK_REAL}, load=(KICK_AT - 8, mixed))
    plain, _ = run(KICK_AT + 4, {}, load=(KICK_AT - 8, mixed))
    assert done[KICK_AT] == KICK_NONE
    assert np.array_equal(accs[KICK_AT], plain[KICK_AT])


def test_centre_spike_wins_over_a_kick():
    kicked, done = run(KICK_AT + 2, {KICK_AT: KICK_REAL}, inits=(0, KICK_AT))
    assert np.array_equal(kicked[KICK_AT], spike()) and done[KICK_AT] == KICK_NONE


def test_kick_wins_over_a_landing_block():
    plain, _ = run(KICK_AT + 2, {}, errors=False)
    kicked, _ = run(KICK_AT + 2, {KICK_AT: KICK_REAL}, shift_at=KICK_AT, errors=False)
    assert np.array_equal(kicked[KICK_AT], kick_rows(plain[KICK_AT - 1], KICK_REAL))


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


def test_requests_follow_steps_of_a_quarter_and_a_half_of_the_dwell():
    seen, left, state = kicks_in_cma(1024)
    assert seen == [(256, KICK_REAL, ACQ_CMA), (512, KICK_CPLX, ACQ_CMA)]
    assert left == 1024 and state == ACQ_RDE


@pytest.mark.parametrize("dwell, expected", [(0, []), (1, []), (2, [(1, KICK_CPLX)]), (3, [(1, KICK_CPLX)]),
                                             (4, [(1, KICK_REAL), (2, KICK_CPLX)]),
                                             (1023, [(255, KICK_REAL), (511, KICK_CPLX)])])
def test_requests_at_short_and_odd_dwells(dwell, expected):
    seen, _, _ = kicks_in_cma(dwell)
    assert [(n, kick) for n, kick, _ in seen] == expected


def test_request_is_held_one_step_and_cleared():
    dwells = list(Config().dwell)
    dwells[ACQ_CMA] = 32
    cfg = replace(Config(), dwell=tuple(dwells), fmt=1)
    mon = Mon(SIZES, cfg)
    mon._enter(ACQ_CMA, 0)
    values = [mon.step(None, 1, 0, cfg).eq_kick for _ in range(20)]
    assert values == [KICK_NONE] * 7 + [KICK_REAL] + [KICK_NONE] * 7 + [KICK_CPLX] + [KICK_NONE] * 4


def test_no_request_in_the_step_of_a_restart():
    seen, left, state = kicks_in_cma(1024, timeout=256)
    assert seen == [] and left == 256 and state == ACQ_AGC
    seen, left, state = kicks_in_cma(1024, timeout=512)
    assert seen == [(256, KICK_REAL, ACQ_CMA)] and left == 512 and state == ACQ_AGC
