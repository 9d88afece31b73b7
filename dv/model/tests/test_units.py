# =============================================================================
# test_units.py : interpolator, gearbox and equalizer self-tests
# =============================================================================

import os
import subprocess
import sys

import numpy as np

from dl_model.interp import SHIFT_DROP, SHIFT_REPEAT, Gearbox, Symbol, farrow
from dl_model.mimo import filter_block, shift_bank
from dl_model.params import build


def test_farrow_follows_the_branch_table():
    from dl_model.interp import HISTORY, KERNEL

    lanes = 8
    rng = np.random.default_rng(7)
    window = rng.integers(-512, 512, size=(2, lanes + HISTORY, 2))
    base = np.minimum(np.arange(lanes + 2), lanes - 1)
    mu = rng.integers(0, 1024, size=lanes + 2)
    out = farrow(window, base, mu, lanes, lanes)
    for m in range(lanes):
        w = window[:, base[m]:base[m] + 6].astype(float)
        b = [np.einsum("t,ptr->pr", np.array(row, dtype=float), w) for row in KERNEL]
        u = mu[m] / 1024
        expect = np.clip((b[0] + u * (b[1] + u * (b[2] + u * b[3]))) / 64, -512, 511)
        assert np.all(np.abs(out[:, m] - expect) <= 1)


def test_farrow_interpolates_between_the_third_and_fourth_sample():
    from dl_model.interp import HISTORY

    lanes = 8
    # w[i] is the sample at position i - 5, and lane m lies at base - 3 + mu
    n = np.arange(lanes + HISTORY) - HISTORY
    tone = np.round(400 * np.cos(2 * np.pi * 0.2 * n + 0.3))
    window = np.zeros((2, lanes + HISTORY, 2), dtype=np.int64)
    window[:, :, 0] = tone
    window[:, :, 1] = -tone
    base = np.minimum(np.arange(lanes + 2), lanes - 1)
    mu = np.array([0, 512, 256, 768, 100, 900, 1023, 1, 0, 0])
    out = farrow(window, base, mu, lanes, lanes)
    for m in range(lanes):
        t = base[m] - 3 + mu[m] / 1024
        expect = 400 * np.cos(2 * np.pi * 0.2 * t + 0.3)
        assert abs(out[0, m, 0] - expect) <= 8
        assert abs(out[0, m, 1] + expect) <= 8


def test_farrow_select_range_zero():
    window = np.ones((2, 13, 2), dtype=np.int64) * 100
    out = farrow(window, np.array([7] + [0] * 9), np.zeros(10), 1, 8)
    assert np.all(out == 0)


def test_interp_front_keeps_five_samples_of_history():
    from dl_model.interp import HISTORY, InterpFront
    from dl_model.ted import Ted

    sizes = build("reduced")
    front = InterpFront(sizes)
    fields = Ted(sizes)._nco(1 << 24)
    data = np.arange(2 * sizes.lanes * 2).reshape(2, sizes.lanes, 2)
    front.step(data, fields)
    assert HISTORY == 5 and np.array_equal(front.history, data[:, -5:])


def symbols(start, count):
    return [Symbol(np.full((2, 2, 2), k, dtype=np.int64), 0) for k in range(start, start + count)]


def drain(gearbox, released):
    while gearbox.can_release():
        gearbox.no_write(1)
        released.append(gearbox.release())


def test_gearbox_conserves_symbols():
    sizes = build("reduced")
    gearbox = Gearbox(sizes)
    rng = np.random.default_rng(2)
    released = []
    written = 0
    for step in range(1, 200):
        count = int(rng.integers(0, 6))
        release = int(gearbox.can_release())
        lost = gearbox.write(symbols(written, count), release, step, 0, 0, 0)
        assert lost == 0
        written += count
        if release:
            released.append(gearbox.release())
    drain(gearbox, released)
    stream = [int(s.data[0, 0, 0]) for block in released for s in block.symbols]
    assert stream == list(range(len(stream)))
    assert [b.seq for b in released] == list(range(len(released)))


def test_gearbox_drop_and_repeat():
    sizes = build("reduced")
    gearbox = Gearbox(sizes)
    assert gearbox.offer(1, 3, SHIFT_DROP)
    assert gearbox.offer(0, 6, SHIFT_REPEAT)
    released = []
    written = 0
    for step in range(1, 40):
        release = int(gearbox.can_release())
        gearbox.write(symbols(written, 3), release, step, 0, 0, 0)
        written += 3
        if release:
            released.append(gearbox.release())
    drain(gearbox, released)
    stream = [int(s.data[0, 0, 0]) for block in released for s in block.symbols]
    expect = list(range(12)) + list(range(13, 25)) + [24] + list(range(25, 40))
    assert stream[:len(expect)] == expect
    assert released[3].shift == SHIFT_DROP and released[3].shift_taps == 1
    assert released[3].dropped[0, 0, 0] == 12
    assert released[6].shift == SHIFT_REPEAT and released[6].shift_taps == 0


def test_gearbox_slip_reported():
    sizes = build("reduced")
    gearbox = Gearbox(sizes)
    lost = gearbox.write(symbols(0, 20), 0, 1, 0, 0, 0)
    assert lost == 4 and gearbox.fill == 16
    assert gearbox.pending_sb[4]["slip"] == 1 and gearbox.pending_sb[4]["slip_syms"] == 4


def test_mimo_centre_tap_passes_on_time_samples():
    sizes = build("reduced")
    window = np.zeros((2, sizes.lanes + sizes.max_taps - 2, 2), dtype=np.int64)
    hist = sizes.max_taps // 2 - 1
    window[0, hist:hist + sizes.lanes, 0] = np.arange(sizes.lanes) * 10
    window[1, hist:hist + sizes.lanes, 1] = np.arange(sizes.lanes) * -7
    bank = np.zeros((2, 2, sizes.max_taps, 2), dtype=np.int64)
    centre = sizes.max_taps // 2
    bank[0, 0, centre, 0] = 256
    bank[1, 1, centre, 0] = 256
    y = filter_block(window, bank, 8, sizes)
    assert y[0, :, 0].tolist() == [0, 20, 40, 60]
    assert y[1, :, 1].tolist() == [0, -14, -28, -42]
    shifted = shift_bank(bank, SHIFT_DROP)
    assert shifted[0, 0, centre + 2, 0] == 256 and shifted[0, 0, 0, 0] == 0


def test_interp_command_line(tmp_path):
    from dl_model.params import MU_W, SMP_W
    from dl_model.ted import Ted
    from dl_model.unitio import pack_complex, pack_fields

    sizes = build("reduced")
    ted = Ted(sizes)
    rng = np.random.default_rng(4)
    lines = []
    for step in range(60):
        fields = ted._nco(1 << 24)
        data = rng.integers(-300, 300, size=(2, sizes.lanes, 2))
        lines.append(f"S {pack_complex(data, SMP_W):x} 0 100 {fields.count} {fields.on_time} "
                     f"{pack_fields(fields.base, sizes.base_w):x} {pack_fields(fields.mu, MU_W):x} 5")
        if step == 10:
            lines.append("R 1 8 1")
    (tmp_path / "in.txt").write_text("\n".join(lines) + "\n")
    model_dir = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    subprocess.check_call([sys.executable, "-m", "dl_model.interp", str(tmp_path / "in.txt"),
                           str(tmp_path / "out.txt")], cwd=model_dir)
    out = (tmp_path / "out.txt").read_text().split("\n")
    blocks = [line for line in out if line.startswith("B ")]
    assert len(blocks) > 40
    assert any(line.startswith("D ") and line.endswith(" 1") for line in out)


def test_ted_error_reaches_nco_after_thirteen_steps():
    from dl_model.config import reset_config
    from dl_model.ted import Ted

    sizes = build("reduced")
    cfg = reset_config()
    error_step = 30
    error = 4000
    runs = []
    for inject in (False, True):
        ted = Ted(sizes)
        ted.detect = lambda count, on_time, data, t=ted: error if inject and t.step_index == error_step else 0
        data = np.zeros((2, sizes.itp_lanes, 2), dtype=np.int64)
        fields, steps = [], {}
        for k in range(1, error_step + 20):
            fields.append(ted.step(0, 1, data, cfg, 1))
            steps[k] = ted.s_reg[k]
        runs.append(fields)
        if inject:
            gain = 15 - 2 * 3
            p_term = (error << gain) >> cfg.ted_kp_shift
            i_term = ((error << (gain + 8)) >> cfg.ted_ki_shift) >> 8
            assert steps[error_step + 9] == 1 << 24
            assert steps[error_step + 10] == cfg.sps * 512 + p_term + i_term
            assert steps[error_step + 11] == cfg.sps * 512 + i_term
    changed = [k + 1 for k, (a, b) in enumerate(zip(*runs))
               if (a.count, a.on_time, list(a.mu)) != (b.count, b.on_time, list(b.mu))]
    assert changed and changed[0] == error_step + 13


def test_foe_first_updates_follow_the_running_mean():
    from dl_model.config import reset_config
    from dl_model.foe import GEAR_START, LOOP_LIMIT, Foe

    cfg = reset_config()
    foe = Foe(build("reduced"))

    # One update per step, F' being the frequency at the end of step - 2
    def update(step, angle):
        foe.block = step
        foe.update(step, angle, cfg, True)
        foe.freq_end[step] = foe.freq

    update(1, 8000)
    first = (1000 << 16) >> GEAR_START
    assert foe.integ == first and foe.updates == 1
    assert foe.freq == (first + ((1000 << 16) >> cfg.foe_kp_shift)) >> 16

    # Update 2^(GEAR_START + 1) + 1: the integral shift moves one gear up
    last = 1 << (GEAR_START + 1)
    for block in range(2, last + 1):
        update(block, 8 * foe.freq_end.get(block - 2, 0))
    before = foe.integ
    update(last + 1, 8 * foe.freq_end[last - 1] + 128)
    assert foe.updates == last + 1 and foe.integ - before == (16 << 16) >> (GEAR_START + 1)

    # Integrator and word clip at the loop limit
    foe = Foe(build("reduced"))
    foe.integ = LOOP_LIMIT - 10
    foe.update(1, 4000, cfg, True)
    assert (foe.integ, foe.word, foe.freq, foe.clamp) == (LOOP_LIMIT, LOOP_LIMIT, 4095, 1)


def test_foe_detector_weights_and_vector_average():
    from dl_model import foe as foe_model

    rng = np.random.default_rng(5)
    unit = foe_model.Foe(build("reduced"))
    symbols = unit.symbols
    y = rng.integers(-300, 300, size=(2, symbols, 2))
    unit.detector(y, True)
    first = unit.average.copy()
    assert first.any()

    # A void block holds the average
    unit.detector(np.zeros_like(y), False)
    assert np.array_equal(unit.average, first)

    unit = foe_model.Foe(build("reduced"))
    unit.detector(y, True)
    unit.prev = np.zeros((2, 2, 2), dtype=np.int64)
    unit.detector(y, True)
    assert np.array_equal(unit.average, first - (first >> 4) + first)


def test_foe_fourth_power_magnitude_is_one_octave():
    from dl_model.foe import WEIGHT_STEPS, complex_square, rnd_by

    rng = np.random.default_rng(6)
    dn = rng.integers(-4095, 4096, size=(4000, 2))
    m = dn[:, 0] ** 2 + dn[:, 1] ** 2
    keep = (m >= 1 << 22) & (m < 1 << 25)
    dn, m = dn[keep], m[keep]
    h = (m >= (1 << 24)).astype(np.int64)
    s = rnd_by(complex_square(dn), 12 + 2 * h[:, None])
    k = sum(((m >> (2 * h)) >= step).astype(np.int64) for step in WEIGHT_STEPS)
    z = rnd_by(complex_square(s), 10 + k[:, None])
    magnitude = np.hypot(z[:, 0], z[:, 1])
    assert magnitude.min() > 2 ** 10 * 0.97 and magnitude.max() < 2 ** 11 * 1.03


def test_iq_estimate_is_the_lane_mean_per_polarization():
    from dl_model.config import reset_config
    from dl_model.ingress import Ingress

    cfg = reset_config()
    unit = Ingress(8)
    raw = np.zeros((2, 8, 2), dtype=np.int64)
    raw[0, :, 0] = 10
    raw[0, :, 1] = 5
    unit.process(raw, cfg, 1)
    block, (kind, gain, phase) = unit.iq_updates[0]
    # I = 40 and Q2 = 20 in DC-stage units: sums 8 * 1200 and 8 * 800, shift 10 + 3
    assert (block, kind) == (0, "add")
    assert gain.tolist() == [300, 0] and phase.tolist() == [200, 0]


def test_settle_filter_spans_the_same_symbols_in_every_build():
    from dl_model.ingress import Ingress

    assert {lanes: Ingress(lanes).settle_shift for lanes in (4, 8, 64)} == {4: 7, 8: 6, 64: 3}

    # Reduced build: a step of 4096 moves P_f by 4096 >> 6 in one block
    unit = Ingress(8)
    unit.settle_updates.append((0, 4096, 4096))
    unit.settle_step()
    assert unit.power_filter == 64 and unit.settle == 0

    # A step down is shifted arithmetically, so it rounds towards minus infinity
    unit.settle_updates.append((0, 0, 4096))
    unit.settle_step()
    assert unit.power_filter == 64 + ((0 - 64) >> 6) == 63


def test_dc_estimate_is_common_to_the_lanes():
    from dl_model.config import reset_config
    from dl_model.ingress import DC_LOOP_DELAY, Ingress

    cfg = reset_config()
    unit = Ingress(8)
    raw = np.zeros((2, 8, 2), dtype=np.int64)
    raw[0, :, 0] = np.arange(8) + 6
    assert DC_LOOP_DELAY == 24
    for block in range(DC_LOOP_DELAY + 1):
        unit.process(raw, cfg, 1)
        # Block 24 is the first to see the update of block 0: lane sum 76, shift 10 + 3
        expect = (65536 * 76) >> 13 if block == DC_LOOP_DELAY else 0
        assert unit.dc[0, 0] == expect and not unit.dc[1].any() and unit.dc[0, 1] == 0


def test_dc_update_skips_a_zoned_block():
    from dataclasses import replace

    from dl_model.config import reset_config
    from dl_model.ingress import DC_LOOP_DELAY, Ingress

    raw = np.zeros((2, 8, 2), dtype=np.int64)
    raw[0, :, 0] = 8
    estimates = {}
    for zoned_step in (None, 23, 24, 25):
        unit = Ingress(8)
        for block in range(DC_LOOP_DELAY + 1):
            # Block 24 holds the update of block 0 alone, with its own shift
            cfg = replace(reset_config(), dc_shift=4 if block == 0 else 10, dc_en=0)
            unit.process(raw if block == 0 else 0 * raw, cfg, 1, zone=block + 1 == zoned_step)
        estimates[zoned_step] = int(unit.dc[0, 0])
    # Block 0 is zoned by the writes of steps 23 and 24
    update = (65536 * 64) >> (4 + 3)
    assert estimates == {None: update, 23: 0, 24: 0, 25: update}


def test_foe_detector_turns_by_eight_times_the_offset():
    from dl_model import foe as foe_model

    unit = foe_model.Foe(build("reduced"))
    turns = 0.01
    n = np.arange(3 * unit.symbols)
    wave = 180 * np.exp(2j * np.pi * turns * n)
    rails = np.stack([np.round(wave.real), np.round(wave.imag)], axis=-1).astype(np.int64)
    block = np.stack([rails, rails])
    angle = 0
    for start in range(0, len(n), unit.symbols):
        angle = unit.detector(block[:, start:start + unit.symbols], True)
    assert abs(angle - round(8 * turns * 65536)) < 60


# -----------------------------------------------------------------------------
# Superframe zones of the IQ estimate
# -----------------------------------------------------------------------------
def zone_config(period=16, groups=12):
    from dataclasses import replace

    from dl_model.config import reset_config

    return replace(reset_config(), pilot_period=period, pilot_groups=groups)


def test_zone_search_lands_lead_k_ahead():
    from dl_model.ingress import SuperframeZones

    sizes = build("reduced")
    cfg = zone_config()
    zones = SuperframeZones(sizes)
    zones.cycle(0, 0, cfg)
    zones.cycle(1, 500, cfg)
    for _ in range(10):
        zones.cycle(1, 500, cfg)
    lb = zones.blocks(cfg)
    expect = 500 + lb * -(-(zones.header - 1 + sizes.lead_k) // lb)
    assert lb == 64 and zones.start == expect and zones.search is None


def test_zone_flags_per_distance_and_per_block():
    from dl_model.ingress import ZONE_WRITES, SuperframeZones

    cfg = zone_config()
    zones = SuperframeZones(build("reduced"))
    assert (zones.header, zones.lead, zones.trail) == (16, 3, 1)
    zones.start = 1000
    flags = []
    # One block per step, as at two samples per symbol
    for step in range(200):
        first = 900 + step
        flags.append(zones.flag(first, 1, cfg))
        zones.end_step(1, cfg)
    started = flags[100:]
    distance = [(1000 - (900 + step)) % 64 for step in range(100, 200)]
    assert not any(flags[:100])
    assert all(flag == (d <= 4 or d >= 47) for flag, d in zip(started, distance))
    assert sum(started[:64]) == 22
    # Block n is zoned by the writes reported in steps s(n) + 22 and s(n) + 23
    assert ZONE_WRITES == (22, 23)
    zoned = [flags[step] or flags[step + 1] for step in range(100, 164)]
    assert sum(zoned) == 23


def test_zone_flags_off_when_zones_cover_the_superframe():
    from dl_model.ingress import SuperframeZones

    zones = SuperframeZones(build("reduced"))
    cfg = zone_config(16, 1)
    zones.start = 10
    assert zones.blocks(cfg) == 20
    assert not any(zones.flag(10 + step, 1, cfg) or zones.end_step(1, cfg) for step in range(40))


def test_blind_iq_update_holds_in_a_zone():
    from dl_model.config import reset_config
    from dl_model.ingress import IQ_LOOP_DELAY, Ingress

    cfg = reset_config()
    raw = np.zeros((2, 8, 2), dtype=np.int64)
    raw[0, :, 0] = 10
    raw[0, :, 1] = 5
    gains = {}
    for zoned_step in (None, 24, 25):
        unit = Ingress(8)
        for block in range(IQ_LOOP_DELAY + 1):
            unit.process(raw, cfg, 1, zone=block + 1 == zoned_step)
        gains[zoned_step] = unit.acc_gain[0]
    # Block 0 is written in steps 23 and 24 and reaches block 23
    assert gains[None] == 300 and gains[24] == 0 and gains[25] == 300
