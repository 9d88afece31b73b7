# =============================================================================
# test_frame_revote.py : header re-votes and re-anchoring of the rotator
# =============================================================================

import numpy as np

from dl_model.config import reset_config
from dl_model.cpr import CprOut
from dl_model.foe import MARK_DATA, MARK_HEADER, MARK_PILOT
from dl_model.frame import BlockFlags, Frame
from dl_model.interp import Block
from dl_model.params import HDR_LEN, build

SIZES = build("reduced")
S = SIZES.symbols
PERIOD = 16
SF_BLOCKS = 64
SF_SYMBOLS = SF_BLOCKS * S
FRAMES = 6


def turn(points, quarters):
    """Multiply [..., rail] points by j^quarters per symbol."""
    out = points.copy()
    q = np.asarray(quarters) % 4
    re, im = points[..., 0], points[..., 1]
    table = [(re, im), (-im, re), (-re, -im), (im, -re)]
    out[..., 0] = np.choose(q, [t[0] for t in table])
    out[..., 1] = np.choose(q, [t[1] for t in table])
    return out


def superframes(header_turns, seed=3):
    """Superframes of both outputs whose header k arrives turned by
    header_turns.get(k, 0) quarters, as from a carrier phase that was off
    only across that header. Data and pilots arrive unturned."""
    rng = np.random.default_rng(seed)
    count = FRAMES * SF_SYMBOLS
    codes = rng.integers(0, 4, size=(2, count))
    sent = np.stack([np.where(codes & 1, -128, 128), np.where(codes & 2, -128, 128)], axis=-1)
    position = np.arange(count) % SF_SYMBOLS
    mark = np.where(position < HDR_LEN, MARK_HEADER,
                    np.where((position - HDR_LEN) % PERIOD == 0, MARK_PILOT, MARK_DATA))
    mark = np.repeat(mark[None], 2, axis=0)
    quarters = np.zeros((2, count), dtype=np.int64)
    for frame, amount in header_turns.items():
        quarters[:, frame * SF_SYMBOLS:frame * SF_SYMBOLS + HDR_LEN] = amount
    return sent, turn(sent, quarters), codes, mark


def run(received, codes, mark):
    frame = Frame(SIZES, reset_config())
    blocks = received.shape[1] // S
    outputs = []
    for index in range(blocks + SIZES.lat_frame):
        cpr_out = None
        if index < blocks:
            lanes = slice(index * S, (index + 1) * S)
            cpr_out = CprOut(Block(index, fo_final=1), received[:, lanes], np.zeros((2, S), dtype=np.int64), None,
                             np.zeros((2, S), dtype=np.int64), mark[:, lanes], codes[:, lanes], True)
            frame.flags[index] = BlockFlags(valid=True, sf_start=index % SF_BLOCKS == 0)
        out = frame.output_step(cpr_out)
        if out is not None:
            outputs.append(out.r)
    return np.concatenate(outputs, axis=1)[:, :blocks * S]


def data_turn(r, sent, frame):
    """Quarter turn of the data symbols of superframe frame in the output."""
    lanes = slice(frame * SF_SYMBOLS + HDR_LEN, (frame + 1) * SF_SYMBOLS)
    found = [q for q in range(4) if np.array_equal(r[:, lanes], turn(sent[:, lanes], q))]
    assert len(found) == 1
    return found[0]


def test_clean_superframes_keep_the_first_anchor():
    sent, received, codes, mark = superframes({})
    r = run(received, codes, mark)
    assert np.array_equal(r, sent)


def test_single_disagreeing_revote_leaves_the_anchor():
    # Header 2 alone votes a quarter turn. Its re-vote differs from header 1,
    # so superframe 3 keeps the anchor, and header 3 disagrees with header 2.
    sent, received, codes, mark = superframes({2: 1})
    r = run(received, codes, mark)
    assert [data_turn(r, sent, k) for k in range(FRAMES)] == [0] * FRAMES
    header = slice(2 * SF_SYMBOLS, 2 * SF_SYMBOLS + HDR_LEN)
    assert np.array_equal(r[:, header], received[:, header])


def test_two_agreeing_revotes_reanchor_at_the_next_superframe_start():
    # Header 0 is decided before the carrier settled, so the first anchor
    # turns the data by one quarter. Header 1 re-votes 0 against the 1 of
    # header 0, header 2 repeats it, and superframe 3 is turned right from
    # its first symbol.
    sent, received, codes, mark = superframes({0: 1})
    r = run(received, codes, mark)
    assert [data_turn(r, sent, k) for k in range(FRAMES)] == [3, 3, 3, 0, 0, 0]
    start = 3 * SF_SYMBOLS
    assert np.array_equal(r[:, start - S:start], turn(sent[:, start - S:start], 3))
    assert np.array_equal(r[:, start:start + S], sent[:, start:start + S])
