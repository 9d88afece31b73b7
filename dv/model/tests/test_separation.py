# =============================================================================
# test_separation.py : separation test of ACQ_CMA and the equalizer kicks
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from dl_model.config import Config
from dl_model.grad import Grad, kick_rows
from dl_model.interp import SHIFT_DROP
from dl_model.mon import (ACQ_CMA, ACQ_FRAME, KICK_CPLX, KICK_NONE, KICK_REAL, SEP_WINDOW, Mon,
                          output_powers)
from dl_model.params import build
from dl_model.qam import FMT_QPSK

from test_sing import CENTRE, LOAD, REBUILD, SIZES, Tap, block, singular_taps

S = SIZES.symbols
REFERENCE = 32768
KURTOSIS_LEVELS = {"qpsk": 2, "16qam": 4, "64qam": 8}


# -----------------------------------------------------------------------------
# Output blocks
# -----------------------------------------------------------------------------
def symbols(rng, fmt, count):
    """Complex symbols of a square format at the reference power."""
    levels = KURTOSIS_LEVELS[fmt]
    grid = 2 * np.arange(levels) - (levels - 1)
    scale = np.sqrt(REFERENCE / (2 * np.mean(grid ** 2)))
    return scale * (rng.choice(grid, count) + 1j * rng.choice(grid, count))


def jones(angle, phase=0.0):
    c, s = np.cos(angle), np.sin(angle)
    return np.array([[c, -s * np.exp(-1j * phase)], [s * np.exp(1j * phase), c]])


def cpr_blocks(rng, fmt, steps, matrix):
    """Blocks on cpr for transmitted symbols seen through matrix."""
    sent = np.stack([symbols(rng, fmt, steps * S), symbols(rng, fmt, steps * S)])
    seen = np.rint(matrix @ sent)
    blocks = []
    for step in range(steps):
        lanes = seen[:, step * S:(step + 1) * S]
        r = np.stack([lanes.real, lanes.imag], axis=-1).astype(np.int64)
        blocks.append(SimpleNamespace(sb=SimpleNamespace(live=1), r=r, live=True))
    return blocks


def test_powers_of_one_block():
    r = np.zeros((2, S, 2), dtype=np.int64)
    r[0, 0] = (181, 0)
    r[0, 1] = (-100, 50)
    r[1, 0] = (0, -181)
    r[1, 1] = (11, 0)
    cpr = SimpleNamespace(sb=SimpleNamespace(live=1), r=r, live=True)
    p = [32761 >> 7, 12500 >> 7]
    q = [32761 >> 7, 121 >> 7]
    assert output_powers(cpr) == (sum(p), sum(q), p[0] * q[0] + p[1] * q[1])
    assert output_powers(replace_live(cpr)) == (0, 0, 0)
    assert output_powers(None) == (0, 0, 0)


def replace_live(cpr):
    return SimpleNamespace(sb=SimpleNamespace(live=0), r=cpr.r, live=False)


# -----------------------------------------------------------------------------
# Decisions of the monitor
# -----------------------------------------------------------------------------
def cma_config(cma_dwell=4000, cma_timeout=0):
    dwell = (2, 2, cma_dwell, 2, 2, 2, 0)
    timeout = (0, 0, cma_timeout, 0, 0, 0, 0)
    return replace(Config(), fmt=FMT_QPSK, dwell=dwell, timeout=timeout, ted_lock_thresh=255)


def walk(cfg, blocks, frame_lock=0):
    """Step the monitor with the blocks on cpr. Returns per step (state, eq_kick)."""
    mon = Mon(build("reduced"), cfg)
    trace = []
    for step, cpr in enumerate(blocks):
        ctl = mon.step(SimpleNamespace(sb=SimpleNamespace(seq=step, ted_lock=0), valid=False), 1, frame_lock,
                       cfg, cpr=cpr)
        trace.append((ctl.state, ctl.eq_kick))
    return trace


def entry_of(trace, state):
    return next(step for step, (now, _) in enumerate(trace) if now == state)


def kicks_of(trace):
    return [(step, kick) for step, (_, kick) in enumerate(trace) if kick != KICK_NONE]


def test_even_mix_is_kicked_real_then_complex():
    blocks = cpr_blocks(np.random.default_rng(1), "qpsk", 800, jones(np.pi / 4))
    trace = walk(cma_config(), blocks)
    entry = entry_of(trace, ACQ_CMA)
    kicks = kicks_of(trace)
    closes = [entry + SEP_WINDOW * k + 3 for k in (1, 2, 3)]
    assert kicks == list(zip(closes, (KICK_REAL, KICK_CPLX, KICK_REAL)))


def test_separated_outputs_are_never_kicked():
    blocks = cpr_blocks(np.random.default_rng(2), "16qam", 1100, jones(0.3))
    assert kicks_of(walk(cma_config(), blocks)) == []


def test_common_power_ramp_is_no_mix():
    blocks = cpr_blocks(np.random.default_rng(10), "qpsk", 800, jones(0.1))
    for step, cpr in enumerate(blocks):
        gain = min(1.0, 0.1 + step / 300)
        cpr.r = np.rint(cpr.r * gain).astype(np.int64)
    assert kicks_of(walk(cma_config(), blocks)) == []


def test_void_blocks_add_nothing():
    blocks = cpr_blocks(np.random.default_rng(3), "qpsk", 1100, jones(np.pi / 4))
    void = [replace_live(cpr) for cpr in blocks]
    assert kicks_of(walk(cma_config(), void)) == []


@pytest.mark.parametrize("timeout, kicked", [(SEP_WINDOW + 1, False), (SEP_WINDOW + 3, False),
                                             (SEP_WINDOW + 4, True)])
def test_restart_after_the_close_discards_the_decision(timeout, kicked):
    blocks = cpr_blocks(np.random.default_rng(4), "qpsk", 300, jones(np.pi / 4))
    trace = walk(cma_config(cma_timeout=timeout), blocks)
    entry = entry_of(trace, ACQ_CMA)
    assert bool(kicks_of(trace)) == kicked
    if kicked:
        assert kicks_of(trace) == [(entry + SEP_WINDOW + 3, KICK_REAL)]


def separated_then_mixed(seed, steps, switch):
    """Separated outputs up to relative step switch of ACQ_CMA, an even mix after."""
    rng = np.random.default_rng(seed)
    separated = cpr_blocks(rng, "qpsk", steps, jones(0.0))
    entry = entry_of(walk(cma_config(cma_dwell=10), separated), ACQ_CMA)
    mixed = cpr_blocks(rng, "qpsk", steps, jones(np.pi / 4))
    return entry, separated[:entry + switch] + mixed[entry + switch:]


def test_no_kick_outside_acq_cma():
    # The first window of ACQ_CMA holds the sums of its steps -3 to 252
    entry, blocks = separated_then_mixed(5, 1200, SEP_WINDOW - 3)
    trace = walk(cma_config(cma_dwell=10), blocks)
    assert entry_of(trace, ACQ_CMA) == entry
    assert entry_of(trace, ACQ_FRAME) == entry + SEP_WINDOW + 4
    assert kicks_of(trace) == []


def test_advance_in_the_decision_step_gives_no_kick():
    # Separated at the first decision, mixed at the second, which falls in
    # the step that reaches the dwell and is discarded
    entry, blocks = separated_then_mixed(6, 800, SEP_WINDOW - 3)
    trace = walk(cma_config(cma_dwell=2 * SEP_WINDOW + 3), blocks)
    assert trace[entry + 2 * SEP_WINDOW + 2][0] == ACQ_CMA
    assert trace[entry + 2 * SEP_WINDOW + 3][0] == ACQ_FRAME
    assert kicks_of(trace) == []


# -----------------------------------------------------------------------------
# Lock test of ACQ_CMA
# -----------------------------------------------------------------------------
def test_cma_ends_after_the_first_separated_decision():
    blocks = cpr_blocks(np.random.default_rng(11), "qpsk", 400, jones(0.2))
    trace = walk(cma_config(cma_dwell=10), blocks)
    entry = entry_of(trace, ACQ_CMA)
    assert trace[entry + SEP_WINDOW + 3][0] == ACQ_CMA
    assert entry_of(trace, ACQ_FRAME) == entry + SEP_WINDOW + 4


def test_mixed_outputs_hold_acq_cma_until_the_timeout():
    blocks = cpr_blocks(np.random.default_rng(12), "qpsk", 1100, jones(np.pi / 4))
    trace = walk(cma_config(cma_dwell=10, cma_timeout=1000), blocks)
    entry = entry_of(trace, ACQ_CMA)
    assert all(state == ACQ_CMA for state, _ in trace[entry:entry + 1000])
    assert trace[entry + 1000][0] != ACQ_CMA
    assert ACQ_FRAME not in [state for state, _ in trace]


def test_the_last_decision_of_the_stay_decides():
    # Separated at the first decision and mixed at the second, which is
    # kicked, so a dwell of 600 ends only after the third
    rng = np.random.default_rng(13)
    separated = cpr_blocks(rng, "qpsk", 1000, jones(0.0))
    mixed = cpr_blocks(rng, "qpsk", 1000, jones(np.pi / 4))
    entry = entry_of(walk(cma_config(cma_dwell=600), separated), ACQ_CMA)
    second = range(entry + SEP_WINDOW - 3, entry + 2 * SEP_WINDOW - 3)
    blocks = [mixed[k] if k in second else separated[k] for k in range(1000)]
    trace = walk(cma_config(cma_dwell=600), blocks)
    assert kicks_of(trace) == [(entry + 2 * SEP_WINDOW + 3, KICK_REAL)]
    assert entry_of(trace, ACQ_FRAME) == entry + 3 * SEP_WINDOW + 4


# -----------------------------------------------------------------------------
# Reach of the test, without noise and with the spike in place
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("fmt, inside", [("qpsk", 0.3), ("16qam", 0.35), ("64qam", 0.4)])
def test_states_near_separation_pass(fmt, inside):
    rng = np.random.default_rng(7)
    for angle in (0.0, inside, np.pi / 2 - inside):
        for phase in (0.0, np.pi / 2):
            blocks = cpr_blocks(rng, fmt, 300, jones(angle, phase))
            assert kicks_of(walk(cma_config(), blocks)) == [], (angle, phase)


@pytest.mark.parametrize("fmt", ["qpsk", "16qam", "64qam"])
@pytest.mark.parametrize("phase", [0.0, np.pi / 2, 1.0])
def test_every_even_mix_is_found_mixed(fmt, phase):
    blocks = cpr_blocks(np.random.default_rng(8), fmt, 300, jones(np.pi / 4, phase))
    trace = walk(cma_config(), blocks)
    assert kicks_of(trace) == [(entry_of(trace, ACQ_CMA) + SEP_WINDOW + 3, KICK_REAL)]


# -----------------------------------------------------------------------------
# Kicks of the accumulators
# -----------------------------------------------------------------------------
def random_acc(rng):
    return rng.integers(-(1 << 23), 1 << 23, size=(2, 2, SIZES.max_taps, 2), dtype=np.int64)


def as_complex(acc):
    return acc[..., 0] + 1j * acc[..., 1]


def three_quarters(v):
    return v - np.floor(v / 4)


def test_kicks_match_the_row_formulas():
    rng = np.random.default_rng(9)
    acc = random_acc(rng) >> 2
    x, y = acc[0].astype(float), acc[1].astype(float)
    real = kick_rows(acc, KICK_REAL)
    assert np.array_equal(real[0], three_quarters(x - y)) and np.array_equal(real[1], three_quarters(y + x))
    cplx = as_complex(kick_rows(acc, KICK_CPLX))
    a = as_complex(acc)
    turned = [a[0] + 1j * a[1], a[1] + 1j * a[0]]
    for row in range(2):
        expected = three_quarters(turned[row].real) + 1j * three_quarters(turned[row].imag)
        assert np.array_equal(cplx[row], expected)
    assert np.array_equal(kick_rows(acc, KICK_NONE), acc)


def test_kicks_saturate_per_rail_and_round_down():
    top, bottom = (1 << 23) - 1, -(1 << 23)
    acc = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    acc[0, 0, 0] = (top, bottom)
    acc[1, 0, 0] = (bottom, top)
    acc[0, 1, 0] = (5, -7)
    acc[1, 1, 0] = (-2, 3)
    real = kick_rows(acc, KICK_REAL)
    assert tuple(real[0, 0, 0]) == (top, bottom) and tuple(real[1, 0, 0]) == (0, 0)
    assert tuple(real[0, 1, 0]) == (7 - 1, -10 + 3) and tuple(real[1, 1, 0]) == (3, -4 + 1)
    cplx = kick_rows(acc, KICK_CPLX)
    assert tuple(cplx[0, 0, 0]) == (0, bottom) and tuple(cplx[1, 0, 0]) == (0, top)
    assert tuple(cplx[0, 1, 0]) == (2, -9 + 3) and tuple(cplx[1, 1, 0]) == (5 - 1, 8 - 2)


def test_kick_separates_an_even_mix():
    spike = np.zeros((2, 2, SIZES.max_taps, 2), dtype=np.int64)
    spike[0, 0, CENTRE, 0] = spike[1, 1, CENTRE, 0] = 1 << 22
    for kick, mix in ((KICK_REAL, jones(np.pi / 4)), (KICK_CPLX, jones(np.pi / 4, np.pi / 2))):
        bank = as_complex(kick_rows(spike, kick))[:, :, CENTRE] / (1 << 22)
        overall = bank @ mix
        # The turn adds to the one of the fiber, so the outputs come out swapped
        assert abs(overall[0, 0]) < 1e-6 and abs(overall[1, 1]) < 1e-6
        assert np.allclose(abs(overall[0, 1]), 0.75 * np.sqrt(2))


# -----------------------------------------------------------------------------
# Kick in the schedule of dl_grad
# -----------------------------------------------------------------------------
def run_grad(steps, kicks, meetings=None):
    """A loaded bank, kicks {step: kind}, meetings {step: eq_init or landing}."""
    meetings = meetings or {}
    cfg = replace(Config(), sing_en=1, sing_thresh=16, mu_shift=16)
    grad = Grad(SIZES, SIZES.upd_delay)
    grad.default_cfg = cfg
    tap = Tap()
    tap.load_pending = True
    tap.load_target = LOAD
    tap.load_taps = singular_taps()
    out = []
    for q in range(steps):
        sb = block(q, SHIFT_DROP) if meetings.get(q) == "landing" else block(q)
        eq_init = int(q == 0 or meetings.get(q) == "eq_init")
        grad.step(q, np.zeros((2, SIZES.lanes, 2), dtype=np.int64), sb, None, eq_init, tap, lambda b: cfg,
                  kicks.get(q, KICK_NONE))
        if grad.load_done:
            tap.load_pending = False
        out.append((grad.acc.copy(), grad.sing_event))
    return out


def test_kick_cancels_the_rebuild_of_its_step():
    out = run_grad(REBUILD + 20, {REBUILD - 1: KICK_REAL})
    assert not any(event for _, event in out)
    assert np.array_equal(out[REBUILD - 1][0], kick_rows(out[REBUILD - 2][0], KICK_REAL))


def test_eq_init_wins_over_a_kick_and_a_kick_over_a_landing():
    step = LOAD + 5
    out = run_grad(step + 2, {step: KICK_CPLX}, {step: "eq_init"})
    assert out[step][0][0, 0, CENTRE, 0] == 1 << 22 and out[step][0][0, 1].sum() == 0
    out = run_grad(step + 2, {step: KICK_CPLX}, {step: "landing"})
    assert np.array_equal(out[step][0], kick_rows(out[step - 1][0], KICK_CPLX))


def test_tap_load_wins_over_a_kick():
    out = run_grad(LOAD + 2, {LOAD - 1: KICK_REAL})
    assert np.array_equal(out[LOAD - 1][0], singular_taps() << 14)
