# =============================================================================
# test_foe_da.py : data-aided frequency estimate of dl_foe for 16QAM
# =============================================================================

from dataclasses import replace

import numpy as np

from dl_model.config import reset_config
from dl_model.fixed import sat
from dl_model.foe import PERR_RESET, Foe, known_points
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
    lines = [f"X da {FMT_16QAM:x} 9 c 0 {PERIOD:x} {GROUPS:x} {bits:x}"]
    outputs = []
    for n in range(150):
        block = Block(n)
        lines.append(f"S {pack_sb(block):x} {pack_complex(y[:, n * S:(n + 1) * S], 10):x} 1 1 {TARGET:x} 2 "
                     f"{pos | (pos << POS_W):x}")
        out = foe.step((y[:, n * S:(n + 1) * S], block), cfg, 1, (1, TARGET, [0, 1], [pos, pos]), [bits, bits])
        if out is not None:
            outputs.append(f"O {out.sb.seq:x} {pack_complex(out.data, 10):x} "
                           f"{pack_ksb(out.ksb_mark, out.ksb_known):x} {pack_phase(out.phase):x} "
                           f"{foe.freq & 0xFFFF:x} {foe.loaded:x} {foe.perr:x}")
        else:
            outputs.append("O 0 0 0 0 0 0 7fff")
    assert foe.loaded
    log = tmp_path / "foe_log.txt"
    log.write_text("\n".join(lines + outputs) + "\n")
    assert foe_check.main([str(log)]) == 0 and " 0 failed" in capsys.readouterr().out
    outputs[120] = outputs[120][:-1] + ("0" if outputs[120][-1] != "0" else "1")
    log.write_text("\n".join(lines + outputs) + "\n")
    assert foe_check.main([str(log)]) == 1 and " 1 failed" in capsys.readouterr().out
