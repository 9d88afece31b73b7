# =============================================================================
# test_fmt_lanes.py : per-lane format select at a superframe start
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from cpr_vectors import cpr_stimulus
from dl_model.config import Config
from dl_model.cpr import Cpr
from dl_model.err import ERR_CMA, ERR_DD, ERR_RDE, STATE_TRACK, Err, mode_vector, rotate_back
from dl_model.params import LAT_ERR, build
from dl_model.qam import FMT_16QAM, FMT_64QAM, FMT_QPSK, decision_code
from dl_model.top import CfgStage, superframe_starts


# =============================================================================
# Published start and lane rule
# =============================================================================
@pytest.mark.parametrize("symbols", (4, 32))
@pytest.mark.parametrize("ref", (0, 1))
def test_lane_switches_at_target_less_its_delay(symbols, ref):
    """Position n*S + l of output o takes the new set from target*S - d_o on."""
    old, new = Config(), replace(Config(), fmt=FMT_64QAM, cma_radius=0x1A0)
    target = 3
    for delay in range(17):
        csr = SimpleNamespace(cfg=new, pend=True, target=target)
        stage = CfgStage(SimpleNamespace(cfg=old, pend=False, target=0))
        stage.csr = csr
        starts = superframe_starts(ref, delay, symbols)
        assert all(back <= 15 and 0 <= lane < symbols for back, lane in starts)
        for seq in range(-5, target + 2):
            fmt, radius = stage.lanes(seq % 65536, (target, starts), symbols)
            for out in range(2):
                d = delay if out == 1 - ref else 0
                switched = seq * symbols + np.arange(symbols) >= target * symbols - d
                assert np.array_equal(fmt[out] == FMT_64QAM, switched), (delay, seq, out)
                assert np.array_equal(radius[out] == 0x1A0, switched)


def test_no_commit_keeps_the_active_set():
    old = replace(Config(), fmt=FMT_16QAM)
    stage = CfgStage(SimpleNamespace(cfg=old, pend=False, target=7))
    fmt, radius = stage.lanes(6, (7, superframe_starts(1, 16, 4)), 4)
    assert (fmt == FMT_16QAM).all() and (radius == old.cma_radius).all()


# =============================================================================
# dl_cpr and dl_err on the grid of each lane
# =============================================================================
def run_cpr(sizes, cfg, stimulus, lane_fmt):
    cpr = Cpr(sizes)
    outputs = []
    for step in stimulus.steps + [None] * sizes.lat_cpr:
        live = step is not None
        outputs.append(cpr.step(step, cfg, lane_fmt if live else None))
    return [out for out in outputs if out is not None and out.live]


def test_uniform_lanes_equal_the_block_format():
    sizes = build("reduced")
    stimulus = cpr_stimulus(sizes, FMT_16QAM, 40, 16, 1e-5, seed=3)
    cfg = replace(Config(), fmt=FMT_16QAM, cpr_window=32)
    lanes = np.full((2, sizes.symbols), FMT_16QAM)
    plain = run_cpr(sizes, cfg, stimulus, None)
    laned = run_cpr(sizes, cfg, stimulus, lanes)
    assert len(plain) == len(laned) == 40
    for a, b in zip(plain, laned):
        assert np.array_equal(a.r, b.r) and np.array_equal(a.dec, b.dec)
        assert np.array_equal(a.theta, b.theta)


def test_mixed_lanes_decide_on_their_own_grid():
    sizes = build("reduced")
    stimulus = cpr_stimulus(sizes, FMT_64QAM, 40, 30, 1e-5, seed=5)
    cfg = Config()
    lanes = np.full((2, sizes.symbols), FMT_QPSK)
    lanes[0, 1:] = FMT_64QAM
    outputs = run_cpr(sizes, cfg, stimulus, lanes)
    for out in outputs:
        for fmt in (FMT_QPSK, FMT_64QAM):
            mask = lanes == fmt
            assert np.array_equal(out.dec[mask], decision_code(out.r, fmt)[mask])


@pytest.mark.parametrize("mode", (ERR_CMA, ERR_RDE, ERR_DD))
def test_error_of_each_lane_follows_its_format(mode):
    rng = np.random.default_rng(9)
    r = rng.integers(-300, 300, size=(2, 4, 2))
    fmt = np.array([[FMT_QPSK, FMT_QPSK, FMT_16QAM, FMT_16QAM], [FMT_64QAM] * 4])
    size = 2 << fmt
    dec = rng.integers(0, size) | (rng.integers(0, size) << 3)
    radius = np.array([[0x200, 0x200, 0x180, 0x180], [0x1A0] * 4])
    got = mode_vector(mode, r, dec, Config(), (fmt, radius))
    for out in range(2):
        for lane in range(4):
            cfg = replace(Config(), fmt=int(fmt[out, lane]), cma_radius=int(radius[out, lane]))
            want = mode_vector(mode, r, dec, cfg)
            assert np.array_equal(got[out, lane], want[out, lane])


def test_blocks_after_the_target_keep_the_active_set():
    """With pend still high, a block after the target uses the active set."""
    old, new = Config(), replace(Config(), fmt=FMT_16QAM)
    stage = CfgStage(SimpleNamespace(cfg=old, pend=False, target=0))
    stage.csr = SimpleNamespace(cfg=new, pend=True, target=9)
    fmt, _ = stage.lanes(10, (9, superframe_starts(0, 5, 4)), 4)
    assert (fmt == FMT_QPSK).all()


# =============================================================================
# Error mode of each symbol
# =============================================================================
LANE_FORMATS = np.array([[FMT_QPSK, FMT_QPSK, FMT_64QAM, FMT_64QAM], [FMT_16QAM, FMT_16QAM, FMT_QPSK, 3]])


def lane_block(sizes, seed):
    rng = np.random.default_rng(seed)
    r = rng.integers(-200, 200, size=(2, sizes.symbols, 2))
    dec = np.zeros((2, sizes.symbols), dtype=np.int64)
    for fmt in (FMT_QPSK, FMT_16QAM, FMT_64QAM):
        mask = LANE_FORMATS == fmt
        dec[mask] = decision_code(r, fmt)[mask]
    theta = rng.integers(0, 65536, size=(2, sizes.symbols))
    return SimpleNamespace(sb=SimpleNamespace(seq=5), r=r, dec=dec, theta=theta)


def lane_errors(block, cfg, ctl_mode, state):
    err = Err(None)
    radius = np.full(LANE_FORMATS.shape, 0x200)
    out = [err.step(block, 1, cfg, ctl_mode, (LANE_FORMATS, radius), state=state)]
    out += [err.step(None, 1, cfg) for _ in range(LAT_ERR)]
    return next(o for o in out if o is not None)[2]


def single_mode_errors(block, cfg, mode):
    radius = np.full(LANE_FORMATS.shape, 0x200)
    return rotate_back(mode_vector(mode, block.r, block.dec, cfg, (LANE_FORMATS, radius)), block.theta)


@pytest.mark.parametrize("state, ctl_mode", ((STATE_TRACK, ERR_CMA), (STATE_TRACK, ERR_RDE), (5, ERR_RDE),
                                             (2, ERR_CMA), (5, 3)))
def test_mode_of_each_symbol_follows_its_lane_format(state, ctl_mode):
    """QPSK lanes take CMA, 16QAM and 64QAM lanes DD-LMS in ACQ_TRACK and
    ctl.err_mode in any other state, whatever format dl_mon applied."""
    sizes = build("reduced")
    block = lane_block(sizes, 4)
    got = lane_errors(block, Config(), ctl_mode, state)
    qam_mode = ERR_DD if state == STATE_TRACK else (ctl_mode if ctl_mode in (ERR_RDE, ERR_DD) else ERR_CMA)
    qpsk = (LANE_FORMATS == FMT_QPSK) | (LANE_FORMATS == 3)
    assert np.array_equal(got[qpsk], single_mode_errors(block, Config(), ERR_CMA)[qpsk])
    assert np.array_equal(got[~qpsk], single_mode_errors(block, Config(), qam_mode)[~qpsk])


@pytest.mark.parametrize("forced", (ERR_CMA, ERR_RDE, ERR_DD, 3))
def test_forced_mode_applies_to_every_symbol(forced):
    sizes = build("reduced")
    block = lane_block(sizes, 6)
    cfg = replace(Config(), err_force=1, err_mode=forced)
    want = single_mode_errors(block, cfg, forced if forced != 3 else ERR_CMA)
    for state in (2, STATE_TRACK):
        assert np.array_equal(lane_errors(block, cfg, ERR_DD, state), want)


def test_new_format_lanes_switch_mode_at_the_superframe_start():
    """Around a QPSK to 64QAM commit in ACQ_TRACK, with dl_mon still giving
    CMA, the mode switches exactly where the grid does, lane by lane."""
    sizes = build("reduced")
    symbols = sizes.symbols
    old, new = Config(), replace(Config(), fmt=FMT_64QAM, cma_radius=649)
    target, starts = 20, superframe_starts(0, 6, symbols)
    stage = CfgStage(SimpleNamespace(cfg=old, pend=False, target=0))
    stage.csr = SimpleNamespace(cfg=new, pend=True, target=target)
    block = lane_block(sizes, 8)
    for seq in range(target - 3, target + 2):
        block.sb.seq = seq
        lanes = stage.lanes(seq, (target, starts), symbols)
        err = Err(None)
        out = [err.step(block, 1, stage.at(seq), ERR_CMA, lanes, state=STATE_TRACK)]
        out += [err.step(None, 1, old) for _ in range(LAT_ERR)]
        got = next(o for o in out if o is not None)[2]
        cma = rotate_back(mode_vector(ERR_CMA, block.r, block.dec, old, lanes), block.theta)
        dd = rotate_back(mode_vector(ERR_DD, block.r, block.dec, old, lanes), block.theta)
        switched = lanes[0] == FMT_64QAM
        assert np.array_equal(switched[0], np.full(symbols, seq >= target)), seq
        assert np.array_equal(got[switched], dd[switched]), seq
        assert np.array_equal(got[~switched], cma[~switched]), seq
