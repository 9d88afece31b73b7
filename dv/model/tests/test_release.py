# =============================================================================
# test_release.py : output release after the receiver has settled
# =============================================================================

from dataclasses import replace
from types import SimpleNamespace

import numpy as np

from dl_model.config import Config, config_from_words, reset_config
from dl_model.cpr import CprOut
from dl_model.frame import BlockFlags, Frame
from dl_model.interp import Block
from dl_model.mon import ACQ_FRAME, ACQ_TRACK, SEP_WINDOW, Mon
from dl_model.params import build
from dl_model.qam import FMT_16QAM, FMT_QPSK

from test_frame_revote import S, SF_BLOCKS, SF_SYMBOLS, SIZES, superframes, turn


# =============================================================================
# Rotator release
# =============================================================================
def run_release(received, codes, mark, settled_from=0, invalid=()):
    """Blocks from settled_from on carry fo_final, blocks in invalid lose
    the controller valid flag. Returns the FrmOut of every block."""
    frame = Frame(SIZES, reset_config())
    blocks = received.shape[1] // S
    outputs = []
    for index in range(blocks + SIZES.lat_frame):
        cpr_out = None
        if index < blocks:
            lanes = slice(index * S, (index + 1) * S)
            sb = Block(index, fo_final=int(index >= settled_from))
            cpr_out = CprOut(sb, received[:, lanes], np.zeros((2, S), dtype=np.int64), None,
                             np.zeros((2, S), dtype=np.int64), mark[:, lanes], codes[:, lanes], True)
            valid = index not in invalid
            previous = index - 1 >= 0 and index - 1 not in invalid
            frame.flags[index] = BlockFlags(valid=valid, sf_start=valid and index % SF_BLOCKS == 0,
                                            abort=previous and not valid)
        out = frame.output_step(cpr_out)
        if out is not None:
            outputs.append(out)
    return outputs[:blocks]


def first_released(outputs):
    return next(index for index, out in enumerate(outputs) if out.valid)


def test_first_superframe_with_a_settled_header_is_released():
    sent, received, codes, mark = superframes({})
    outputs = run_release(received, codes, mark)
    start = first_released(outputs)
    assert start == 0
    assert outputs[start].sf_start
    assert all(out.valid for out in outputs[start:])
    assert not any(out.abort for out in outputs)


def test_header_decided_before_the_frequency_settled_is_not_released():
    sent, received, codes, mark = superframes({})
    outputs = run_release(received, codes, mark, settled_from=SF_BLOCKS + 4)
    assert first_released(outputs) == 2 * SF_BLOCKS


def test_no_release_without_the_tag():
    sent, received, codes, mark = superframes({})
    outputs = run_release(received, codes, mark, settled_from=1 << 20)
    assert not any(out.valid or out.sf_start or out.abort for out in outputs)


def test_released_superframe_is_turned_by_its_own_header():
    # The header of superframe 0 arrives turned, that of superframe 1 does not
    sent, received, codes, mark = superframes({0: 1}, seed=5)
    outputs = run_release(received, codes, mark, settled_from=4)
    start = first_released(outputs)
    assert start == SF_BLOCKS
    r = np.concatenate([out.r for out in outputs[start:2 * SF_BLOCKS]], axis=1)
    assert np.array_equal(r, sent[:, SF_SYMBOLS:2 * SF_SYMBOLS])


def test_abort_only_after_a_release():
    sent, received, codes, mark = superframes({})
    unreleased = run_release(received, codes, mark, settled_from=SF_BLOCKS + 4, invalid=(10,))
    assert not any(out.abort for out in unreleased)
    released = run_release(received, codes, mark, invalid=(SF_BLOCKS + 10,))
    aborts = [index for index, out in enumerate(released) if out.abort]
    assert aborts == [SF_BLOCKS + 10]
    assert first_released(released[SF_BLOCKS + 10:]) + SF_BLOCKS + 10 == 2 * SF_BLOCKS


# =============================================================================
# Monitor release and QPSK frequency test
# =============================================================================
# With no block on cpr the first separation decision finds the outputs
# separated, and ACQ_CMA ends in the step after it
CMA_STAY = SEP_WINDOW + 4


def walk(cfg_of, steps, final_from=0):
    mon = Mon(build("reduced"), cfg_of(0))
    trace = []
    for step in range(steps):
        cfg = cfg_of(step)
        ctl = mon.step(SimpleNamespace(sb=Block(step), valid=False), 1, 1, cfg, foe_final=int(step >= final_from))
        trace.append((ctl.state, ctl.track))
    return trace


def fast(fmt, track_dwell):
    return replace(Config(), fmt=fmt, dwell=(2, 2, 2, 2, 2, 2, track_dwell), timeout=(0,) * 7,
                   ted_lock_thresh=255, rde_window=0)


def test_qpsk_frame_lock_waits_for_the_frequency():
    cfg = fast(FMT_QPSK, 0)
    early = walk(lambda step: cfg, 40 + CMA_STAY)
    late = walk(lambda step: cfg, 40 + CMA_STAY, final_from=30 + CMA_STAY)
    entry = next(step for step, (state, _) in enumerate(early) if state == ACQ_TRACK)
    assert late[entry][0] == ACQ_FRAME
    assert next(step for step, (state, _) in enumerate(late) if state == ACQ_TRACK) == 30 + CMA_STAY
    assert all(track == (state == ACQ_TRACK) for state, track in early)


def test_qam_release_follows_the_track_dwell():
    dwell = 7
    trace = walk(lambda step: fast(FMT_16QAM, dwell), 60 + CMA_STAY)
    entry = next(step for step, (state, _) in enumerate(trace) if state == ACQ_TRACK)
    release = next(step for step, (_, track) in enumerate(trace) if track)
    assert release == entry + dwell
    assert all(track for _, track in trace[release:])


def test_release_kept_across_a_format_change():
    def cfg_of(step):
        step -= CMA_STAY
        return fast(FMT_QPSK if step >= 40 else FMT_16QAM, 4) if step < 50 else fast(FMT_16QAM, 4)
    trace = walk(cfg_of, 60 + CMA_STAY)
    release = next(step for step, (_, track) in enumerate(trace) if track)
    assert release < 40 + CMA_STAY
    assert all(state == ACQ_TRACK and track for state, track in trace[release:])


def start_up_config(fmt_name):
    """Configuration after the start-up writes of the penalty runs."""
    from penalty import start_up_writes

    from dl_model.csr import Csr

    csr = Csr(build("reduced"))
    for addr, data in start_up_writes(fmt_name):
        assert not csr.write(addr, data, 0xF, {"rel": 0})
    return config_from_words(csr.words)


def test_start_up_release_dwell_of_qam():
    assert start_up_config("16qam").dwell[ACQ_TRACK] == 192
    assert start_up_config("64qam").dwell[ACQ_TRACK] == 192
    assert start_up_config("qpsk").dwell[ACQ_TRACK] == 0


def test_start_up_release_follows_the_entry_by_the_dwell():
    cfg = fast(FMT_16QAM, start_up_config("16qam").dwell[ACQ_TRACK])
    trace = walk(lambda step: cfg, 400 + CMA_STAY)
    entry = next(step for step, (state, _) in enumerate(trace) if state == ACQ_TRACK)
    release = next(step for step, (_, track) in enumerate(trace) if track)
    assert release == entry + 192
    assert not any(track for _, track in trace[:release])
