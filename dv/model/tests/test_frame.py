# =============================================================================
# test_frame.py : cycle-slip decisions and correction tags of dl_frame
# =============================================================================

import numpy as np

from dl_model.config import reset_config
from dl_model.cpr import CprOut
from dl_model.foe import MARK_DATA, MARK_PILOT
from dl_model.frame import SLIP_REACH, BlockFlags, Frame, in_cone
from dl_model.interp import Block
from dl_model.params import build

PERIOD = 16
SIZES = build("reduced")
S = SIZES.symbols


def turn(points, quarters):
    """Multiply [..., rail] points by j^quarters per symbol."""
    out = points.copy()
    q = np.asarray(quarters) % 4
    re, im = points[..., 0], points[..., 1]
    table = [(re, im), (-im, re), (-re, -im), (im, -re)]
    out[..., 0] = np.choose(q, [t[0] for t in table])
    out[..., 1] = np.choose(q, [t[1] for t in table])
    return out


def stream(count, slips, jumps, seed=1):
    """Symbols of both outputs with pilots every PERIOD symbols.

    slips: {output: [(position, quarters)]} turns every symbol from position
    on, jumps: {output: [positions]} with a jump flag.
    """
    rng = np.random.default_rng(seed)
    codes = rng.integers(0, 4, size=(2, count))
    sent = np.stack([np.where(codes & 1, -128, 128), np.where(codes & 2, -128, 128)], axis=-1)
    quarters = np.zeros((2, count), dtype=np.int64)
    for out, events in slips.items():
        for position, amount in events:
            quarters[out, position:] += amount
    received = turn(sent, quarters)
    mark = np.where(np.arange(count) % PERIOD == 0, MARK_PILOT, MARK_DATA)
    mark = np.repeat(mark[None], 2, axis=0)
    jump = np.zeros((2, count), dtype=np.int64)
    for out, positions in jumps.items():
        jump[out, positions] = 1
    return sent, received, codes, mark, jump


def run_output_path(received, codes, mark, jump, valid=None):
    frame = Frame(SIZES, reset_config())
    count = received.shape[1]
    blocks = count // S
    outputs, pulses = [], []
    for index in range(blocks + SIZES.lat_frame):
        cpr_out = None
        if index < blocks:
            lanes = slice(index * S, (index + 1) * S)
            cpr_out = CprOut(Block(index), received[:, lanes], np.zeros((2, S), dtype=np.int64), None,
                             jump[:, lanes], mark[:, lanes], codes[:, lanes], True)
            # The lock controller's flags of the block, valid unless told otherwise
            frame.flags[index] = BlockFlags(valid=True if valid is None else valid(index))
        out = frame.output_step(cpr_out)
        pulses.append(frame.cslip.copy())
        if out is not None:
            outputs.append(out.r)
    r = np.concatenate(outputs, axis=1)
    return r[:, :count], np.array(pulses)


def test_clean_stream_is_unchanged():
    sent, received, codes, mark, jump = stream(400, {}, {0: [37, 200], 1: [90]})
    r, pulses = run_output_path(received, codes, mark, jump)
    assert np.array_equal(r, sent) and not pulses.any()


def test_slip_corrected_from_the_flagged_symbol():
    sent, received, codes, mark, jump = stream(400, {0: [(150, 1)]}, {0: [20, 150], 1: [150]})
    r, pulses = run_output_path(received, codes, mark, jump)
    assert np.array_equal(r, sent)
    assert pulses[:, 0].sum() == 1 and not pulses[:, 1].any()


def test_slip_of_three_quarters_on_output_one():
    sent, received, codes, mark, jump = stream(400, {1: [(201, 3)]}, {1: [201]})
    r, pulses = run_output_path(received, codes, mark, jump)
    assert np.array_equal(r, sent)
    assert pulses[:, 1].sum() == 1 and not pulses[:, 0].any()


def test_unflagged_slip_starts_at_the_previous_pilot():
    # The pilot at 160 differs without a flag, and the pilot at 176 repeats it
    sent, received, codes, mark, jump = stream(400, {0: [(155, 2)]}, {})
    r, pulses = run_output_path(received, codes, mark, jump)
    assert np.array_equal(r[:, :155], sent[:, :155])
    assert np.array_equal(r[0, 155:160], turn(sent[0, 155:160], 2))
    assert np.array_equal(r[0, 160:], sent[0, 160:])
    assert np.array_equal(r[1], sent[1])
    assert pulses[:, 0].sum() == 1


def test_single_wrong_pilot_is_not_a_slip():
    sent, received, codes, mark, jump = stream(400, {}, {})
    received[0, 160] = turn(received[0, 160], 1)
    r, pulses = run_output_path(received, codes, mark, jump)
    expect = sent.copy()
    expect[0, 160] = turn(sent[0, 160], 1)
    assert np.array_equal(r, expect) and not pulses.any()


def test_correction_reaches_back_at_most_the_segment():
    # Pilots every 160 symbols, flag 140 symbols before the pilot at 160
    count = 480
    sent, received, codes, _, jump = stream(count, {0: [(20, 1)]}, {0: [20]})
    mark = np.where(np.arange(count) % 160 == 0, MARK_PILOT, MARK_DATA)
    mark = np.repeat(mark[None], 2, axis=0)
    r, _ = run_output_path(received, codes, mark, jump)
    start = 160 - SLIP_REACH
    assert np.array_equal(r[0, start:], sent[0, start:])
    assert np.array_equal(r[0, 20:start], turn(sent[0, 20:start], 1))
    assert np.array_equal(r[0, :20], sent[0, :20])


def test_invalid_blocks_clear_the_decisions():
    # The turn at 150 happens in invalid blocks, so the next pilot primes
    sent, received, codes, mark, jump = stream(400, {0: [(150, 1)]}, {0: [150]})
    low = range(36, 41)
    r, pulses = run_output_path(received, codes, mark, jump, lambda index: index not in low)
    assert not pulses.any()
    assert np.array_equal(r[0, 150:], received[0, 150:])


# -----------------------------------------------------------------------------
# Cone of the pilot decisions
# -----------------------------------------------------------------------------
def place(point, magnitudes):
    """Point with the signs of point and the given |re|, |im|."""
    return np.array([np.sign(point[0]) * magnitudes[0], np.sign(point[1]) * magnitudes[1]])


def tilt(point, degrees):
    """Turn point by degrees, rounded to integers."""
    angle = np.arctan2(point[1], point[0]) + np.radians(degrees)
    radius = np.hypot(point[0], point[1])
    return np.rint([radius * np.cos(angle), radius * np.sin(angle)]).astype(np.int64)


def test_cone_edge():
    # 16 * |y - x| against 9 * (x + y)
    assert not in_cone(50, 14) and not in_cone(-14, 50)
    assert in_cone(49, -14) and in_cone(-14, -49)
    assert in_cone(-512, -512) and not in_cone(0, 0)


def test_pilot_just_past_the_boundary_is_not_a_slip():
    # A flag before the pilot, which lies in the next quadrant on the cone edge
    sent, received, codes, mark, jump = stream(400, {}, {0: [150]})
    received[0, 160] = place(turn(sent[0, 160], 1), (50, 14))
    r, pulses = run_output_path(received, codes, mark, jump)
    expect = sent.copy()
    expect[0, 160] = received[0, 160]
    assert np.array_equal(r, expect) and not pulses.any()


def test_pilot_inside_another_cone_is_a_slip():
    # The same pilot one step inside the cone of the next quadrant gives a false
    # slip from the flag, which the pilots at 176 and 192 turn back from 176
    sent, received, codes, mark, jump = stream(400, {}, {0: [150]})
    received[0, 160] = place(turn(sent[0, 160], 1), (49, 14))
    r, pulses = run_output_path(received, codes, mark, jump)
    expect = sent.copy()
    expect[0, 150:176] = turn(sent[0, 150:176], 3)
    expect[0, 160] = turn(received[0, 160], 3)
    assert np.array_equal(r, expect)
    assert list(np.flatnonzero(pulses[:, 0])) == [160 // S + 1, 192 // S + 1]
    assert not pulses[:, 1].any()


def test_tilted_pilot_after_a_slip_is_corrected():
    # 27 degrees from the centre of the new quadrant is inside the cone
    sent, received, codes, mark, jump = stream(400, {0: [(150, 1)]}, {0: [150]})
    received[0, 160] = tilt(received[0, 160], -27)
    r, pulses = run_output_path(received, codes, mark, jump)
    expect = sent.copy()
    expect[0, 160] = turn(received[0, 160], 3)
    assert np.array_equal(r, expect)
    assert list(np.flatnonzero(pulses[:, 0])) == [160 // S + 1]
    assert not pulses[:, 1].any()


def test_slip_outside_the_cone_is_taken_at_the_next_pilot_from_its_flag():
    # At 35 degrees the pilot at 160 is kept, and the pilot at 176 starts at 150
    sent, received, codes, mark, jump = stream(400, {0: [(150, 1)]}, {0: [150]})
    received[0, 160] = tilt(received[0, 160], 35)
    r, pulses = run_output_path(received, codes, mark, jump)
    expect = sent.copy()
    expect[0, 160] = turn(received[0, 160], 3)
    assert np.array_equal(r, expect)
    assert pulses[:, 0].sum() == 1 and not pulses[:, 1].any()
    assert np.flatnonzero(pulses[:, 0])[0] == 176 // S + 1


def test_pilot_outside_the_cone_keeps_the_pending_quadrant():
    # The pilot at 176 lies past the boundary to a third quadrant and is kept,
    # so the pilot at 192 repeats the pending quadrant of 160
    sent, received, codes, mark, jump = stream(400, {0: [(155, 2)]}, {})
    received[0, 176] = tilt(received[0, 176], -50)
    r, pulses = run_output_path(received, codes, mark, jump)
    expect = sent.copy()
    expect[0, 155:160] = turn(sent[0, 155:160], 2)
    expect[0, 176] = turn(received[0, 176], 2)
    assert np.array_equal(r, expect)
    assert list(np.flatnonzero(pulses[:, 0])) == [192 // S + 1]
    assert not pulses[:, 1].any()
