# =============================================================================
# test_flow.py : file formats, build constants and a short model run
# =============================================================================

import os
import re
import subprocess
import sys

import numpy as np
import pytest

from ber_curves import ber_awgn, ebn0_for_ber
from dl_model.config import Config, reset_config
from dl_model.interp import Block
from dl_model.params import build
from dl_model.unitio import pack_sb, unpack_sb
from dl_model.vectors import read_input

MODEL_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PKG = os.path.join(MODEL_DIR, "..", "..", "rtl", "common", "dl_pkg.sv")


def test_reset_config_matches_register_map():
    assert reset_config() == Config()


def test_constants_follow_dl_pkg():
    import dl_model.params as params
    text = open(PKG).read()
    for name in ("LAT_INGRESS", "LAT_INTERP", "LAT_FOE", "LAT_ERR", "LAT_DEMAP"):
        value = int(re.search(rf"localparam int {name}\s*=\s*(\d+);", text).group(1))
        assert value == getattr(params, name), name


def test_equalizer_constants_per_build():
    expect = {
        "full":    (6, 8, 52, 84),
        "reduced": (5, 6, 56, 118),
        "formal":  (5, 6, 64, 158),
    }
    for name, values in expect.items():
        sizes = build(name)
        assert (sizes.lat_mimo, sizes.lat_grad, sizes.upd_delay, sizes.lead_k) == values, name


def test_gradient_is_mean_of_positions():
    from dl_model.grad import norm_factor
    assert [norm_factor(n) for n in (4, 8, 16, 32)] == [512, 256, 128, 64]
    assert max(abs(norm_factor(n) * n / 2048 - 1) for n in range(4, 33)) < 0.0055


def test_input_file_records(tmp_path):
    path = tmp_path / "input.txt"
    path.write_text("W 054 00008000 f\nG\nT 1\nX marker\nW 008 00000001 1\nI 00ff\nT 0\nG\n")
    cycles, bits = read_input(str(path))
    assert len(cycles) == 3 and bits == 16
    assert cycles[0].writes == [(0x54, 0x8000, 0xF)] and cycles[0].tready is True
    assert cycles[1].valid and cycles[1].tdata == 0xFF and cycles[1].tready is False
    assert cycles[1].writes == [(0x8, 1, 1)]


def test_cycle_slip_file(tmp_path):
    from dl_model.vectors import write_cycle_slips
    path = tmp_path / "model_cycle_slips.txt"
    write_cycle_slips(str(path), [(2378, 1), (2379, 2)])
    assert path.read_text() == "2378 1\n2379 2\n"


def test_sideband_round_trip():
    block = Block(0x1234, slip=1, slip_syms=7, shift=1, shift_taps=1,
                  dropped=np.arange(8).reshape(2, 2, 2) - 4, smp_cfg=1, agc_gain=0x123, ted_lock=9)
    back = unpack_sb(pack_sb(block))
    assert (back.seq, back.slip, back.slip_syms, back.shift, back.shift_taps) == (0x1234, 1, 7, 1, 1)
    assert (back.smp_cfg, back.agc_gain, back.ted_lock) == (1, 0x123, 9)
    assert np.array_equal(back.dropped, block.dropped)


def test_awgn_curves():
    assert abs(float(ber_awgn("qpsk", 7.0)) - 7.7267e-4) < 1e-7
    assert abs(ebn0_for_ber("qpsk", 1e-3) - 6.79) < 0.01
    assert float(ber_awgn("64qam", 10.0)) > float(ber_awgn("16qam", 10.0)) > float(ber_awgn("qpsk", 10.0))


def test_short_run_is_deterministic_and_leaves_nothing_to_compare(tmp_path):
    from float_model import write_input
    run = tmp_path / "run"
    write_input(str(run), lanes=8, frames=3, ebn0_db=12, pilot_period=16, pilot_groups=2)
    runner = os.path.join(MODEL_DIR, "run_model.py")
    subprocess.check_call([sys.executable, runner, str(run)], stdout=subprocess.DEVNULL)
    first = (run / "model_beats.txt").read_text()
    (run / "beats.txt").write_text(first)
    (run / "snapshots.txt").write_text((run / "model_snapshots.txt").read_text())
    subprocess.check_call([sys.executable, runner, str(run)], stdout=subprocess.DEVNULL)
    assert (run / "model_beats.txt").read_text() == first
    # Three superframes do not reach tracking, and an empty comparison fails
    assert first == ""
    assert (run / "model_cycle_slips.txt").read_text() == ""
    compare = os.path.join(MODEL_DIR, "compare.py")
    assert subprocess.call([sys.executable, compare, str(run)], stdout=subprocess.DEVNULL) == 1


def test_compare_reports_mismatch(tmp_path):
    (tmp_path / "model_beats.txt").write_text("00ff 1 1 1\n0001 1 0 0\n")
    (tmp_path / "beats.txt").write_text("00ff 1 1 1\n0002 1 0 0\n")
    compare = os.path.join(MODEL_DIR, "compare.py")
    result = subprocess.run([sys.executable, compare, str(tmp_path)], capture_output=True, text=True)
    assert result.returncode == 1
    assert "beat 1: field tdata expected 1 seen 2" in result.stdout
    assert result.stdout.strip().endswith("1 passed, 1 failed")


def test_unit_latencies_in_steps(tmp_path):
    from float_model import write_input
    from dl_model.params import LAT_ERR, LAT_FOE
    from dl_model.top import Top
    run = tmp_path / "run"
    write_input(str(run), lanes=8, frames=12, ebn0_db=12, pilot_period=16, pilot_groups=2)
    cycles, _ = read_input(str(run / "input.txt"))
    sizes = build("reduced")
    top = Top(sizes)
    seen = {"mimo": [], "foe": [], "cpr": [], "err": [], "frm": []}
    hooked = None
    for cycle in cycles[:400]:
        dp = top.dp
        if dp is not hooked:
            hooked = dp
            step = {"q": -1}

            def wrap(unit, name, seq_of):
                original = unit.step

                def call(*args, **kwargs):
                    out = original(*args, **kwargs)
                    seq = seq_of(out)
                    if seq is not None:
                        seen[name].append((step["q"], seq))
                    return out
                unit.step = call

            original_mimo = dp.mimo.step

            def mimo_call(q, *args):
                step["q"] = q
                out = original_mimo(q, *args)
                if out is not None:
                    seen["mimo"].append((q, out[1].seq))
                return out
            dp.mimo.step = mimo_call
            wrap(dp.foe, "foe", lambda o: o.sb.seq if o is not None and o.live else None)
            wrap(dp.cpr, "cpr", lambda o: o.sb.seq if o is not None and o.live else None)
            wrap(dp.err, "err", lambda o: o[0] if o is not None else None)
            original_out = dp.frame.output_step

            def frame_call(cpr_out, *args):
                out = original_out(cpr_out, *args)
                if out is not None and out.sb is not None:
                    seen["frm"].append((step["q"], out.sb.seq))
                return out
            dp.frame.output_step = frame_call
        top.step_cycle(cycle)
    lat_mimo = sizes.lat_mimo
    expect = {"mimo": lat_mimo, "foe": lat_mimo + LAT_FOE, "cpr": lat_mimo + LAT_FOE + sizes.lat_cpr,
              "err": lat_mimo + LAT_FOE + sizes.lat_cpr + LAT_ERR,
              "frm": lat_mimo + LAT_FOE + sizes.lat_cpr + sizes.lat_frame}
    for name, delay in expect.items():
        assert seen[name], name
        assert all(q - seq == delay for q, seq in seen[name]), (name, delay, seen[name][:3])


def test_replay_compare_finds_offset_and_mismatch(tmp_path):
    import pickle

    records = [None, (5, 0x11), (6, 0x22), (7, 0x33)]
    with open(tmp_path / "mimo_expect.pkl", "wb") as handle:
        pickle.dump(records, handle)
    log = ["O 0 0 0 0", "O 1 0 0 0", "O 2 1 5 11", "O 3 1 6 22", "O 4 1 7 33"]
    (tmp_path / "mimo_rtl.txt").write_text("\n".join(log) + "\n")
    tool = os.path.join(MODEL_DIR, "replay_compare.py")
    result = subprocess.run([sys.executable, tool, "mimo", str(tmp_path)], capture_output=True, text=True)
    assert result.returncode == 0 and "offset 1" in result.stdout

    (tmp_path / "mimo_rtl.txt").write_text("\n".join(log[:-1] + ["O 4 1 7 34"]) + "\n")
    result = subprocess.run([sys.executable, tool, "mimo", str(tmp_path)], capture_output=True, text=True)
    assert result.returncode == 1
    assert result.stdout.strip().endswith("3 passed, 1 failed")
