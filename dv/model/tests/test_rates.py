# =============================================================================
# test_rates.py : timing loop, interpolator and gearbox from 2.0 to 2.5 sps
# =============================================================================

from dataclasses import replace

import numpy as np
import pytest

from dl_model.config import reset_config
from dl_model.interp import Gearbox, InterpFront
from dl_model.params import build
from dl_model.ted import FRAC, S_MAX, Ted

ROLLOFF = 0.25
SPAN = 8
RMS = 45.0


def rrc(t):
    """Root raised cosine at times t in symbols, unit energy per symbol."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    edge = 1.0 / (4.0 * ROLLOFF)
    zero = np.abs(t) < 1e-9
    corner = np.abs(np.abs(t) - edge) < 1e-9
    rest = ~(zero | corner)
    out[zero] = 1.0 - ROLLOFF + 4.0 * ROLLOFF / np.pi
    out[corner] = ROLLOFF / np.sqrt(2.0) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * ROLLOFF)) +
                                           (1 - 2 / np.pi) * np.cos(np.pi / (4 * ROLLOFF)))
    x = t[rest]
    out[rest] = ((np.sin(np.pi * x * (1 - ROLLOFF)) + 4 * ROLLOFF * x * np.cos(np.pi * x * (1 + ROLLOFF))) /
                 (np.pi * x * (1 - (4 * ROLLOFF * x) ** 2)))
    return out


def stream(sps, count, seed, phase=0.3):
    """QPSK on both polarizations sampled at sps, 10-bit rails [pol][sample][rail]."""
    rng = np.random.default_rng(seed)
    symbols = int(count / sps) + 2 * SPAN + 4
    data = (2 * rng.integers(0, 2, size=(2, symbols, 2)) - 1) / np.sqrt(2.0)
    times = phase + np.arange(count) / sps + SPAN
    out = np.zeros((2, count, 2))
    for k in range(-SPAN, SPAN + 1):
        index = np.floor(times).astype(np.int64) + k
        weight = rrc(times - index)
        out += data[:, index, :] * weight[None, :, None]
    return np.clip(np.round(out * RMS), -512, 511).astype(np.int64)


def run_loop(sps, programmed, steps=2500, seed=1):
    """Closed timing loop of the reduced build on a stream at sps, with
    TED_SPS set for programmed. Blocks reach dl_interp 14 steps after they
    enter, as behind dl_ingress."""
    sizes = build("reduced")
    lanes = sizes.lanes
    cfg = replace(reset_config(), sps=int(round(programmed * 16384)))
    samples = stream(sps, (steps + 1) * lanes, seed)
    front = InterpFront(sizes)
    ted = Ted(sizes)
    gearbox = Gearbox(sizes)
    fields = ted.step(0, 1, np.zeros((2, sizes.itp_lanes, 2), dtype=np.int64), cfg, 0)
    pending = []
    log = {"count": [], "s": [], "lock": [], "clamp": [], "lost": 0, "symbols": 0, "bases": [],
           "i": []}
    for t in range(2, steps + 1):
        block = t - 15
        if block >= 0:
            data = samples[:, block * lanes:(block + 1) * lanes, :]
        else:
            data = np.zeros((2, lanes, 2), dtype=np.int64)
        (count, on_time, values, _), symbols, _ = front.step(data, fields)
        release = int(gearbox.can_release())
        log["lost"] += gearbox.write(pending, release, t, 0, 0, 0)
        log["symbols"] += len(pending)
        pending = symbols
        if release:
            gearbox.release()
        log["count"].append(fields.count)
        log["bases"].append(fields.base[:fields.count].copy())
        fields = ted.step(count, on_time, values, cfg, 1)
        log["s"].append(ted.s_reg[ted.step_index])
        log["lock"].append(fields.lock)
        log["clamp"].append(ted.clamp)
        log["i"].append(ted.i_reg)
    return sizes, log


@pytest.mark.parametrize("sps, ppm", [(2.0, 100), (2.0, -100), (2.25, 100), (2.37, -100),
                                      (2.5, 100), (2.5, -100)])
def test_loop_follows_every_rate(sps, ppm):
    actual = sps / (1.0 + ppm * 1e-6)
    sizes, log = run_loop(actual, sps)
    lanes = sizes.lanes
    tail = slice(len(log["s"]) // 2, None)
    step = np.mean(log["s"][tail]) / 2 ** FRAC
    assert abs(step - actual / 2) < 2e-4 * actual
    assert abs(np.mean(log["count"][tail]) - 2 * lanes / actual) < 0.01 * lanes
    assert max(log["lock"][tail]) < 32
    assert not any(log["clamp"][tail])
    assert log["lost"] == 0
    assert abs(log["symbols"] - (len(log["count"]) - 20) * lanes / actual) < 4 * lanes


@pytest.mark.parametrize("sps", [2.0, 2.25, 2.37, 2.5])
def test_nco_fields_keep_the_contract(sps):
    sizes, log = run_loop(sps, sps, steps=600)
    lanes = sizes.lanes
    for count, bases in zip(log["count"], log["bases"]):
        if count == 0:
            continue
        assert (4 * lanes) // 5 - 1 <= count <= lanes + 1
        for m, base in enumerate(bases):
            assert max(0, m - 1) <= base <= min(lanes - 1, m + m // 4 + 2)


def test_nominal_step_beyond_the_range_clamps_without_windup():
    sizes, log = run_loop(2.6, 2.6, steps=1500)
    assert all(log["clamp"][20:])
    assert max(log["s"]) == S_MAX
    assert max(log["i"]) <= 0
