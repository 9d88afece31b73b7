# =============================================================================
# test_foe_da.py : data-aided frequency estimate of dl_foe for 16QAM
# =============================================================================

from dataclasses import replace

import numpy as np

from dl_model.config import reset_config
from dl_model.fixed import sat
from dl_model.foe import PERR_RESET, Foe, known_points, signed16
from dl_model.interp import Block
from dl_model.params import build
from dl_model.qam import FMT_16QAM, FMT_QPSK

SIZES = build("reduced")
S = SIZES.symbols
PERIOD, GROUPS = 16, 12
LENGTH = 64 + PERIOD * GROUPS
TARGET = 10


def bank_and_codes(rng):
    codes = rng.integers(0, 4, size=(2, 64 + 128))
    bits = 0
    for out in range(2):
        for i in range(64):
            bits |= int(codes[out, i]) << (128 * out + 2 * i)
        for k in range(128):
            bits |= int(codes[out, 64 + k]) << (256 + 256 * out + 2 * k)
    return bits, codes


def superframe_symbols(count, codes, rng, offset):
    """Both outputs, 16QAM data and corner known symbols, turned by offset turns per symbol."""
    position = np.arange(count) % LENGTH
    levels = np.array([-192, -64, 64, 192])
    points = levels[rng.integers(0, 4, size=(2, count, 2))].astype(float)
    for out in range(2):
        header = position < 64
        pilot = ~header & ((position - 64) % PERIOD == 0)
        index = np.where(header, position, 64 + (position - 64) // PERIOD)
        corner = 192 * known_points(codes[out, index])
        points[out] = np.where((header | pilot)[:, None], corner, points[out])
    turn = np.exp(2j * np.pi * offset * np.arange(count))
    value = (points[..., 0] + 1j * points[..., 1]) * turn
    return sat(np.round(np.stack([value.real, value.imag], axis=-1)).astype(np.int64), 10)


def run(fmt, offset, blocks=260, seed=3):
    rng = np.random.default_rng(seed)
    bits, codes = bank_and_codes(rng)
    cfg = replace(reset_config(), fmt=fmt, pilot_period=PERIOD, pilot_groups=GROUPS,
                  foe_kp_shift=9, foe_ki_shift=12)
    y = superframe_symbols(blocks * S, codes, rng, offset)
    foe = Foe(SIZES)
    pos = (TARGET * S) % LENGTH
    map_state = (True, TARGET, [0, 1], [pos, pos])
    history = []
    for n in range(blocks):
        foe.step((y[:, n * S:(n + 1) * S], Block(n)), cfg, 1, map_state, [bits, bits])
        history.append((foe.loaded, foe.freq, foe.perr))
    return foe, history


def test_header_loads_the_offset_and_pilots_track():
    offset = 0.01
    foe, history = run(FMT_16QAM, offset, blocks=700)
    loads = [n for n in range(1, len(history)) if history[n][0] and not history[n - 1][0]]
    # The first whole header after the mapping ends in block 79, loaded 21 steps later
    assert len(loads) == 1 and loads[0] == 79 + 21
    assert abs(history[loads[0]][1] - offset * 65536) <= 8
    assert history[loads[0]][2] == PERR_RESET >> 3
    # The pilot loop rings at kp 9 and ki 12, and settles within a few hundred blocks
    assert foe.perr < 1500 and abs(foe.freq - offset * 65536) <= 8
    assert foe.updates == 0


def test_qpsk_blocks_never_load():
    foe, history = run(FMT_QPSK, 0.0, blocks=200)
    assert not any(loaded for loaded, _, _ in history)
    assert foe.perr == PERR_RESET >> 3


def test_check_script_round_trip(tmp_path, capsys):
    import foe_check

    from dl_model.params import POS_W
    from dl_model.unitio import pack_complex, pack_ksb, pack_phase, pack_sb

    rng = np.random.default_rng(4)
    bits, codes = bank_and_codes(rng)
    y = superframe_symbols(150 * S, codes, rng, 0.004)
    cfg = replace(reset_config(), fmt=FMT_16QAM, pilot_period=PERIOD, pilot_groups=GROUPS,
                  foe_kp_shift=9, foe_ki_shift=12)
    pos = (TARGET * S) % LENGTH
    foe = Foe(SIZES)
    lines = [f"X da {FMT_16QAM:x} 9 c 0 {PERIOD:x} {GROUPS:x} 0 {bits:x}"]
    outputs = []
    for n in range(150):
        block = Block(n)
        lines.append(f"S {pack_sb(block):x} {pack_complex(y[:, n * S:(n + 1) * S], 10):x} 1 1 {TARGET:x} 2 "
                     f"{pos | (pos << POS_W):x}")
        out = foe.step((y[:, n * S:(n + 1) * S], block), cfg, 1, (1, TARGET, [0, 1], [pos, pos]), [bits, bits])
        if out is not None:
            outputs.append(f"O {out.sb.seq:x} {pack_complex(out.data, 10):x} "
                           f"{pack_ksb(out.ksb_mark, out.ksb_known):x} {pack_phase(out.phase):x} "
                           f"{foe.freq & 0xFFFF:x} {foe.loaded:x} {foe.perr:x} {foe.final:x}")
        else:
            outputs.append("O 0 0 0 0 0 0 7fff 0")
    assert foe.loaded
    log = tmp_path / "foe_log.txt"
    log.write_text("\n".join(lines + outputs) + "\n")
    assert foe_check.main([str(log)]) == 0 and " 0 failed" in capsys.readouterr().out
    outputs[120] = outputs[120][:-1] + ("0" if outputs[120][-1] != "0" else "1")
    log.write_text("\n".join(lines + outputs) + "\n")
    assert foe_check.main([str(log)]) == 1 and " 1 failed" in capsys.readouterr().out


# -----------------------------------------------------------------------------
# Header sum over K superframes, loop clear while foe_run is low
# -----------------------------------------------------------------------------
FIRST_DONE = 79
SUPERFRAME_BLOCKS = LENGTH // S


def run_steps(offset, blocks, hdr_avg=0, low=(0, 0), noise=0.0, seed=3, fmt=FMT_16QAM):
    """Loads as (step, c, F after the load) and the outputs of every step."""
    rng = np.random.default_rng(seed)
    bits, codes = bank_and_codes(rng)
    cfg = replace(reset_config(), fmt=fmt, pilot_period=PERIOD, pilot_groups=GROUPS,
                  foe_kp_shift=9, foe_ki_shift=12, foe_hdr_avg=hdr_avg)
    y = superframe_symbols(blocks * S, codes, rng, offset)
    if noise:
        y = sat(y + np.round(noise * rng.normal(size=y.shape)).astype(np.int64), 10)
    foe = Foe(SIZES)
    pos = (TARGET * S) % LENGTH
    map_state = (True, TARGET, [0, 1], [pos, pos])
    loads = []
    load = foe.load

    def recorded(c):
        load(c)
        loads.append((foe.block - 1, int(c), foe.freq))
    foe.load = recorded
    outputs = []
    for n in range(blocks):
        run_bit = 0 if low[0] <= n < low[1] else 1
        outputs.append(foe.step((y[:, n * S:(n + 1) * S], Block(n)), cfg, run_bit, map_state, [bits, bits]))
    return foe, loads, outputs


def header_sum(outputs, first_done, count):
    """C of count whole headers of both outputs, the first ending in block
    first_done, taken from the output stream, each product weighted by
    j*(64-j)/16."""
    from dl_model.foe import MARK_HEADER, quadrant

    blocks = [out for out in outputs if out is not None and out.position is not None]
    last = first_done + (count - 1) * SUPERFRAME_BLOCKS
    begin = first_done - 64 // S
    total = np.zeros(2, dtype=np.int64)
    for o in range(2):
        r = np.concatenate([out.data[o] for out in blocks if begin <= out.sb.seq <= last])
        known = np.concatenate([out.ksb_known[o] for out in blocks if begin <= out.sb.seq <= last])
        mark = np.concatenate([out.ksb_mark[o] for out in blocks if begin <= out.sb.seq <= last])
        position = np.concatenate([out.position[o] for out in blocks if begin <= out.sb.seq <= last])
        for i in range(1, len(r)):
            if mark[i] != MARK_HEADER or position[i] == 0:
                continue
            re = int(r[i, 0] * r[i - 1, 0] + r[i, 1] * r[i - 1, 1])
            im = int(r[i, 1] * r[i - 1, 0] - r[i, 0] * r[i - 1, 1])
            for _ in range((quadrant(known[i]) - quadrant(known[i - 1])) % 4):
                re, im = im, -re
            weight = (int(position[i]) * (64 - int(position[i]))) >> 4
            total += (re * weight, im * weight)
    return total


def test_header_sum_loads_after_k_headers():
    offset = 0.01
    for hdr_avg, count in ((0, 1), (1, 2), (2, 4), (4, 16), (7, 16)):
        done = FIRST_DONE + (count - 1) * SUPERFRAME_BLOCKS
        foe, loads, _ = run_steps(offset, done + 30, hdr_avg=hdr_avg)
        assert [step for step, _, _ in loads] == [done + 21], hdr_avg
        assert abs(loads[0][2] - offset * 65536) <= 8
        assert foe.headers == 0


def test_header_sum_is_the_exact_sum_of_k_headers():
    from dl_model.foe import vector_angle_scalar

    count = 4
    foe, loads, outputs = run_steps(0.003, FIRST_DONE + 3 * SUPERFRAME_BLOCKS + 30, hdr_avg=2, noise=40.0)
    total = header_sum(outputs, FIRST_DONE, count)
    assert len(loads) == 1 and loads[0][1] == vector_angle_scalar(*(int(v) >> 8 for v in total))
    # One header alone gives another estimate at this noise
    single = header_sum(outputs, FIRST_DONE + 3 * SUPERFRAME_BLOCKS, 1)
    assert vector_angle_scalar(*(int(v) >> 8 for v in single)) != loads[0][1]


def test_foe_run_low_clears_the_loop_and_the_header_count():
    # Four headers end in blocks 79, 143, 207 and 271. foe_run low in steps
    # 150 to 175 drops the two collected, and the collection restarts at the
    # header of block 192, so the fourth header ends in block 399.
    foe, loads, _ = run_steps(0.01, 430, hdr_avg=2, low=(150, 176))
    assert [step for step, _, _ in loads] == [399 + 21]

    # A load, then a window without foe_run: the loop holds its reset state
    # until the next whole header after the window is loaded
    offset = 0.01
    rng_blocks = 340
    foe, loads, _ = run_steps(offset, rng_blocks, low=(300, 330))
    assert (foe.integ, foe.word, foe.updates, foe.freq, foe.clamp, foe.loaded) == (0, 0, 0, 0, 0, 0)
    assert foe.perr == PERR_RESET >> 3
    foe, loads, _ = run_steps(offset, 430, low=(300, 330))
    # The out block of the last low step is 325, inside the header of block 320
    assert [step for step, _, _ in loads] == [FIRST_DONE + 21, 399 + 21]
    assert abs(loads[1][2] - offset * 65536) <= 8


def test_load_clips_at_the_detector_range():
    from dl_model.foe import LOOP_LIMIT

    offset = 0.07
    foe, loads, _ = run_steps(offset, FIRST_DONE + 25)
    assert abs(loads[0][1] - offset * 65536) <= 8
    assert loads[0][2] == 4095 and foe.word == LOOP_LIMIT and foe.clamp == 1


def test_qpsk_loop_restarts_from_reset_without_foe_run():
    from dl_model.config import reset_config as config

    rng = np.random.default_rng(6)
    foe = Foe(SIZES)
    cfg = config()
    points = 200 * (1 - 2 * rng.integers(0, 2, size=(2, 400 * S, 2)))
    turn = np.exp(2j * np.pi * 0.004 * np.arange(400 * S))
    value = (points[..., 0] + 1j * points[..., 1]) * turn
    y = np.stack([np.round(value.real), np.round(value.imag)], axis=-1).astype(np.int64)
    history = []
    for n in range(400):
        run_bit = 0 if 300 <= n < 302 else 1
        foe.step((y[:, n * S:(n + 1) * S], Block(n)), cfg, run_bit, None, [0, 0])
        history.append((foe.updates, foe.integ, foe.freq))
    assert history[299][0] > 250 and history[299][2] != 0
    assert history[300] == (0, 0, 0) and history[301] == (0, 0, 0)
    # The detector updates go on from the first gear after the window
    assert history[302][0] == 1


def test_load_in_flight_is_made_after_a_short_foe_run_low_window():
    # The completion of block 79 is due in step 100. A window of three steps
    # without foe_run before it clears the loop but not the request.
    offset = 0.01
    foe, loads, _ = run_steps(offset, 110, low=(90, 93))
    assert [step for step, _, _ in loads] == [FIRST_DONE + 21]
    assert abs(loads[0][2] - offset * 65536) <= 8 and foe.loaded


def test_start_up_header_count_follows_the_frame_length():
    from penalty import header_average

    assert [header_average(length, 32) for length in (256, 1024, 1040, 2048, 8192)] == [4, 4, 3, 3, 1]
    assert [header_average(length, 4) for length in (96, 256, 1024)] == [4, 3, 1]


def header_estimate(deviation, offset=0.02):
    """Error of the estimate from one header per output whose symbols 0 and
    63 are turned by +deviation and -deviation radians, in units."""
    from types import SimpleNamespace

    from dl_model.foe import MARK_HEADER

    foe = Foe(SIZES)
    rng = np.random.default_rng(3)
    codes = rng.integers(0, 4, size=(2, 64))
    j = np.arange(64)
    points = (1 - 2 * (codes & 1)) + 1j * (1 - 2 * (codes >> 1 & 1))
    turn = 2 * np.pi * offset * j + deviation * ((j == 0).astype(float) - (j == 63))
    symbols = 128 * points * np.exp(1j * turn)
    angle = None
    for block in range(64 // S):
        lanes = slice(block * S, (block + 1) * S)
        data = np.stack([np.round(symbols[:, lanes].real), np.round(symbols[:, lanes].imag)], axis=-1).astype(np.int64)
        out = SimpleNamespace(data=data, ksb_known=codes[:, lanes], position=np.tile(j[lanes], (2, 1)),
                              ksb_mark=np.full((2, S), MARK_HEADER))
        angle = foe.collect(out) if angle is None else angle
        foe.da_prev = (data[:, -1].copy(), codes[:, lanes][:, -1].copy())
    return int(signed16(angle)) - offset * 65536


def test_header_weights_leave_out_the_end_symbols():
    # Equal weights would give 2 * 0.05 / 63 rad, 16.5 units, and the weights
    # 2 * 3 * 0.05 / 2696 rad, 1.2 units, within the resolution of the angle
    assert abs(header_estimate(0.0)) <= 1.0
    assert abs(header_estimate(0.05)) <= 5.0
