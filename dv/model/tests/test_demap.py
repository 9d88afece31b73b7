# =============================================================================
# test_demap.py : QAM soft demapping and slot layout self-tests
# =============================================================================

import os
import subprocess
import sys
from types import SimpleNamespace

import numpy as np
import pytest

from dl_model.demap import (LLR_W, Packer, rail_labels, rail_llrs, slot_word,
                            symbol_llrs)
from dl_model.foe import MARK_DATA, MARK_PILOT
from dl_model.frame import FrmOut
from dl_model.interp import Block
from dl_model.params import build
from dl_model.qam import FMT_16QAM, FMT_64QAM, FMT_QPSK, level_index

FORMATS = (FMT_QPSK, FMT_16QAM, FMT_64QAM)
RAILS = np.arange(-512, 512)
NOISE = (0, 1, 2, 3, 5, 100, 1024, 4095, 40000, 65535)


# -----------------------------------------------------------------------------
# Independent references
# -----------------------------------------------------------------------------
SPEC_LABELS = {
    FMT_QPSK:  ["1", "0"],
    FMT_16QAM: ["10", "11", "01", "00"],
    FMT_64QAM: ["100", "101", "111", "110", "010", "011", "001", "000"],
}


def levels_of(fmt):
    """Ideal levels at the reference power of 32768 LSB^2."""
    count = len(SPEC_LABELS[fmt])
    step = (3 * 32768 / (2 * (count * count - 1))) ** 0.5
    return [(2 * i - count + 1) * step for i in range(count)], step


def maxlog(x, nv, fmt, bit):
    """(D1 - D0)/nv in floating point, labels from the table."""
    points, _ = levels_of(fmt)
    labels = SPEC_LABELS[fmt]
    ones = min((x - p) ** 2 for p, lab in zip(points, labels) if lab[bit] == "1")
    zeros = min((x - p) ** 2 for p, lab in zip(points, labels) if lab[bit] == "0")
    return (ones - zeros) / max(nv, 1)


def qpsk_before(x, nv):
    """QPSK LLR as first released, kept to hold the QPSK path."""
    x = np.asarray(x, dtype=np.int64)
    nv = max(int(nv), 1)
    e = nv.bit_length() - 1
    f = ((nv << (15 - e)) >> 9) & 63
    p = np.abs(x) * int(np.floor(2 ** 14 / (64 + f) + 0.5))
    if e == 0:
        u = 2 * p
    elif e == 1:
        u = p
    else:
        u = (p + (1 << (e - 2))) >> (e - 1)
    mag = np.clip(u, 1, 15)
    return np.where(x < 0, -mag, mag)


# -----------------------------------------------------------------------------
# Labels and LLRs
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("fmt", FORMATS)
def test_labels_match_table(fmt):
    width = len(SPEC_LABELS[fmt][0])
    assert [format(int(v), f"0{width}b") for v in rail_labels(fmt)] == SPEC_LABELS[fmt]


def test_qpsk_unchanged():
    for nv in NOISE + tuple(range(0, 65536, 997)):
        assert np.array_equal(rail_llrs(RAILS, nv, FMT_QPSK)[:, 0], qpsk_before(RAILS, nv))
        assert np.array_equal(rail_llrs(RAILS, nv, 3), rail_llrs(RAILS, nv, FMT_QPSK))


@pytest.mark.parametrize("fmt", FORMATS)
def test_sign_agrees_with_decision(fmt):
    points, _ = levels_of(fmt)
    labels = np.array([[int(c) for c in lab] for lab in SPEC_LABELS[fmt]])
    decided = labels[level_index(RAILS, fmt)]
    for nv in NOISE:
        values = rail_llrs(RAILS, nv, fmt)
        assert np.all(values != 0)
        assert np.all(np.abs(values) <= 15)
        assert np.array_equal(values < 0, decided == 1)


@pytest.mark.parametrize("fmt", FORMATS)
def test_llr_follows_maxlog(fmt):
    """Within the reciprocal error, the rounding and the breaks moved to the
    integer thresholds (under 0.3 per bit and 0.3 of t), before the clip."""
    _, step = levels_of(fmt)
    for nv in (64, 700, 1024, 3000, 20000):
        values = rail_llrs(RAILS, nv, fmt)
        bits = values.shape[1]
        breaks = 0.0 if fmt == FMT_QPSK else 4 * step * (0.3 * bits + 0.3) / nv
        for bit in range(bits):
            exact = np.array([maxlog(int(x), nv, fmt, bit) for x in RAILS])
            ideal = np.clip(np.abs(exact), 1, 15)
            assert np.all(np.abs(np.abs(values[:, bit]) - ideal) <= 0.5 + np.abs(exact) / 60 + breaks)
            strong = np.abs(exact) >= 1
            assert np.all(np.sign(exact[strong]) == np.sign(values[strong, bit]))


def test_llr_points():
    # 16QAM at nv = 1024: b0 at x = 200 is 4*57.24*(2*200 - 115)/1024 = 64, clipped
    assert rail_llrs(np.array([200]), 1024, FMT_16QAM).tolist() == [[15, 15]]
    # 16QAM b1 at x = 100, nv = 1024: (15*458 + 2^10) >> 11 = 3, inner level so negative
    assert rail_llrs(np.array([100]), 1024, FMT_16QAM)[0, 1] == -3
    # 16QAM at x = -114: the inner level, and t of b1 is 1
    assert rail_llrs(np.array([-114]), 1024, FMT_16QAM).tolist() == [[-15, -1]]
    # 64QAM b1 at the threshold 112 is 1, the sign of the upper level 140 (label 001)
    assert rail_llrs(np.array([112]), 65535, FMT_64QAM).tolist() == [[1, 1, -1]]
    # 64QAM at the most negative value, labels 100: 225*(1712, 744, 344) >> 17
    assert rail_llrs(np.array([-512]), 65535, FMT_64QAM).tolist() == [[-3, 1, 1]]


# -----------------------------------------------------------------------------
# Slot layout and packing
# -----------------------------------------------------------------------------
def field(word, index):
    value = (word >> (LLR_W * index)) & 31
    return value - 32 if value >= 16 else value


@pytest.mark.parametrize("fmt", FORMATS)
def test_slot_layout(fmt):
    rng = np.random.default_rng(fmt)
    r = rng.integers(-512, 512, size=(2, 2))
    values = symbol_llrs(r, 500, fmt)
    m = values.shape[-1]
    word = slot_word(values[0], values[1])
    assert word >> (10 * m) == 0
    half = m // 2
    for j in range(half):
        assert field(word, j) == rail_llrs(r[0, 0], 500, fmt)[j]
        assert field(word, half + j) == rail_llrs(r[0, 1], 500, fmt)[j]
        assert field(word, m + j) == rail_llrs(r[1, 0], 500, fmt)[j]
        assert field(word, m + half + j) == rail_llrs(r[1, 1], 500, fmt)[j]


def frame_block(seq, r, start=False, pilot=None):
    mark = np.full(r.shape[:2], MARK_DATA, dtype=np.int64)
    if pilot is not None:
        mark[:, pilot] = MARK_PILOT
    return FrmOut(Block(seq), True, start, False, r, np.zeros(r.shape[:2], dtype=np.int64), mark,
                  np.zeros_like(mark))


def test_beat_spans_format_change():
    sizes = build("reduced")
    s = sizes.symbols
    rng = np.random.default_rng(5)
    blocks = [rng.integers(-300, 300, size=(2, s, 2)) for _ in range(3)]
    packer = Packer(sizes)
    fmts = (FMT_16QAM, FMT_64QAM, FMT_64QAM)
    beats = []
    for seq, (r, fmt) in enumerate(zip(blocks, fmts)):
        beats += packer.step(frame_block(seq, r, start=seq == 0, pilot=0 if seq == 0 else None), 1, 900, fmt)
    beats += packer.step(None, 1, 900)
    for _ in range(12):
        beats += packer.step(None, 1, 900)
    slots = [slot for beat in beats for slot in beat.slots]
    expect = [slot_word(*symbol_llrs(blocks[0][:, lane], 900, FMT_16QAM)) for lane in range(1, s)]
    expect += [slot_word(*symbol_llrs(blocks[b][:, lane], 900, FMT_64QAM)) for b in (1, 2) for lane in range(s)]
    assert slots[:len(expect)] == expect
    assert beats[0].start and len(beats[0].slots) == s
    assert slots[s - 2] >> 40 == 0 and slots[s - 1] >> 40 != 0


# -----------------------------------------------------------------------------
# Unit vectors
# -----------------------------------------------------------------------------
def test_vectors_round_trip(tmp_path):
    script = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "demap_vectors.py")
    subprocess.run([sys.executable, script, "write", str(tmp_path), "--fmt", "16qam", "--change-fmt", "64qam",
                    "--blocks", "90", "--abort-at", "30", "--stop-at", "70"], check=True, capture_output=True)
    expect = (tmp_path / "demap_expect.txt").read_text()
    assert expect.count("\n") > 20
    (tmp_path / "beats.txt").write_text(expect)
    run = subprocess.run([sys.executable, script, "check", str(tmp_path)], capture_output=True, text=True)
    assert run.returncode == 0 and " 0 failed" in run.stdout

    lines = expect.splitlines()
    lines[3] = lines[3][:5] + ("0" if lines[3][5] != "0" else "1") + lines[3][6:]
    (tmp_path / "beats.txt").write_text("\n".join(lines) + "\n")
    run = subprocess.run([sys.executable, script, "check", str(tmp_path)], capture_output=True, text=True)
    assert run.returncode == 1 and " 1 failed" in run.stdout
