# =============================================================================
# test_dc_gear.py : DC estimate leak gear or clear at the first lattice
# =============================================================================

from dataclasses import replace

import numpy as np

from dl_model.config import reset_config
from dl_model.ingress import DC_LOOP_DELAY, Ingress, SuperframeZones
from dl_model.params import build


class FixedZones:
    """Zones that report a lattice start in chosen steps."""

    def __init__(self, starts, clear=False):
        self.starts = set(starts)
        self.clear = clear
        self.first_lattice = False
        self.first_clear = False
        self.step = 0

    def next_step(self):
        self.step += 1
        self.first_lattice = self.step in self.starts
        self.first_clear = self.first_lattice and self.clear


def run(raw_of_block, blocks, starts, dc_shift=10, zoned=(), clear=False):
    unit = Ingress(8)
    unit.zones = FixedZones(starts, clear)
    cfg = replace(reset_config(), dc_shift=dc_shift)
    history = []
    for block in range(blocks):
        unit.zones.next_step()
        unit.process(raw_of_block(block), cfg, 1, zone=unit.zones.step in zoned)
        history.append((int(unit.dc[0, 0]), unit.dc_grow, unit.dc_count))
    return unit, history


def constant(value):
    raw = np.zeros((2, 8, 2), dtype=np.int64)
    raw[0, :, 0] = value
    return lambda block: raw


# Reset state
def test_no_lattice_keeps_dc_shift():
    _, history = run(constant(8), DC_LOOP_DELAY + 2, starts=())
    assert history[DC_LOOP_DELAY][0] == (65536 * 64) >> (10 + 3)
    assert all(grow == 15 and count == 0 for _, grow, count in history)


def test_no_lattice_uses_a_longer_dc_shift():
    _, history = run(constant(8), DC_LOOP_DELAY + 2, starts=(), dc_shift=14)
    assert history[DC_LOOP_DELAY][0] == (65536 * 64) >> (14 + 3)


def test_first_gear_spans_512_samples_in_every_build():
    assert [Ingress(lanes).dc_grow_first for lanes in (64, 8, 4)] == [3, 6, 7]


# Gear at the first lattice
def test_first_lattice_keeps_the_mean_and_sets_the_gear():
    # r in step 123 = s(100) + 22, so block 100 takes the gear in the step of block 124
    _, history = run(constant(8), 126, starts=[123], dc_shift=14)
    before = history[123][0]
    assert before > 0 and history[123][1:] == (15, 0)
    value, grow, count = history[124]
    assert value == before - (before >> 6) + ((65536 * 64) >> (6 + 3))
    assert (grow, count) == (6, 1)


def test_gear_comes_before_a_zoned_update():
    # Block 100 lies in a zone: the mean holds and no update is counted
    _, history = run(constant(8), 126, starts=[123], zoned=[123])
    assert history[123][0] > 0
    assert history[124] == (history[123][0], 6, 0)


def test_mean_is_kept_and_converges_through_the_lattice():
    target = 65536 * 8
    _, history = run(constant(8), 124 + 7 * 64, starts=[123], dc_shift=14)
    values = [value for value, _, _ in history[123:]]
    assert all(later >= earlier for earlier, later in zip(values, values[1:]))
    # Three gears (7 x 64 updates) leave less than 5 % of the gap at the lattice
    assert target - values[-1] < 0.05 * (target - values[0])


# Clear at the first lattice when the zones leave few samples
def test_clear_drops_the_mean_and_starts_the_leak_at_ten():
    _, history = run(constant(8), 126, starts=[123], dc_shift=14, clear=True)
    assert history[123][0] > 0
    value, grow, count = history[124]
    assert value == (65536 * 64) >> (10 + 3)
    assert (grow, count) == (10, 1)


def test_clear_comes_before_a_zoned_update():
    _, history = run(constant(8), 126, starts=[123], zoned=[123], clear=True)
    assert history[124] == (0, 10, 0)


def first_lattice_flags(name, groups):
    zones = SuperframeZones(build(name))
    cfg = replace(reset_config(), pilot_period=16, pilot_groups=groups)
    zones.start = 1000
    zones.flag(1000, 1, cfg)
    return zones.first_lattice, zones.first_clear


def test_clear_only_where_the_zones_leave_fewer_than_64_samples():
    # ZB < Lb < ZB + 64/LANES holds only at L 96 in the reduced and formal builds
    assert first_lattice_flags("reduced", 2) == (True, True)
    assert first_lattice_flags("formal", 2) == (True, True)
    for name, groups in (("reduced", 1), ("reduced", 4), ("reduced", 12), ("formal", 4),
                         ("full", 2), ("full", 10), ("full", 12)):
        assert first_lattice_flags(name, groups) == (True, False)


# Growth of the leak shift
def test_growth_shift_steps_after_two_to_the_g_updates():
    blocks = DC_LOOP_DELAY + 64 + 128 + 4
    _, history = run(constant(4), blocks, starts=[23], dc_shift=15)
    grows = [grow for _, grow, _ in history[DC_LOOP_DELAY:]]
    assert grows[0] == 6
    assert grows.index(7) == 63 and grows.index(8) == 63 + 128


def test_zoned_blocks_do_not_count():
    zoned = range(30, 60)
    _, history = run(constant(4), DC_LOOP_DELAY + 100, starts=[23], dc_shift=15, zoned=zoned)
    # k in steps 30 to 59 zones blocks 6 to 36, which leave g and u as they are
    updates = 100 - len(range(6, 37))
    assert history[-1][1:] == (7, updates - 64)


def test_growth_stops_at_fifteen():
    unit = Ingress(8)
    unit.dc_grow, unit.dc_count = 14, (1 << 14) - 1
    unit._update_dc(0, np.zeros((2, 2), dtype=np.int64), 15)
    assert (unit.dc_grow, unit.dc_count) == (15, 0)
    unit._update_dc(1, np.zeros((2, 2), dtype=np.int64), 15)
    assert (unit.dc_grow, unit.dc_count) == (15, 0)


def test_shift_is_the_smaller_of_growth_and_dc_shift():
    blocks = DC_LOOP_DELAY + 2
    _, low = run(constant(4), blocks, starts=[23], dc_shift=4)
    _, high = run(constant(4), blocks, starts=[23], dc_shift=14)
    assert low[DC_LOOP_DELAY][0] == (65536 * 32) >> (4 + 3)
    assert high[DC_LOOP_DELAY][0] == (65536 * 32) >> (6 + 3)


# First-lattice flag
def test_only_the_first_lattice_sets_the_gear():
    zones = SuperframeZones(build("reduced"))
    cfg = replace(reset_config(), pilot_period=16, pilot_groups=12)
    firsts = []
    for start in (1000, 1200):
        zones.start = start
        for first in range(start - 2, start + 2):
            zones.flag(first, 1, cfg)
            firsts.append(zones.first_lattice)
            zones.end_step(1, cfg)
    assert firsts == [False, False, True, False] + [False] * 4
