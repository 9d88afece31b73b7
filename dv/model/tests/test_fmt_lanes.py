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
from dl_model.err import ERR_CMA, ERR_DD, ERR_RDE, mode_vector
from dl_model.params import build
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
