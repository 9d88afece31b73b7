# =============================================================================
# test_prune.py : gradient positions and normalization for every N_samp
# =============================================================================

import numpy as np

from dl_model.grad import norm_factor, position_offset, positions

TABLE = {
    (4, 4): [0, 1, 2, 3],
    (32, 4): [0, 8, 16, 24],
    (32, 5): [0, 6, 12, 19, 25],
    (32, 12): [0, 2, 5, 8, 10, 13, 16, 18, 21, 24, 26, 29],
    (32, 32): list(range(32)),
}


def test_positions_of_the_table():
    for (symbols, num_samp), expected in TABLE.items():
        assert positions(symbols, num_samp) == expected


def test_positions_are_distinct_and_spread_for_every_setting():
    for symbols in (4, 32):
        for num_samp in range(4, symbols + 1):
            lanes = positions(symbols, num_samp)
            assert len(set(lanes)) == num_samp
            assert lanes[0] == 0 and lanes[-1] < symbols
            gaps = np.diff(lanes)
            assert gaps.max() - gaps.min() <= 1


def test_norm_is_the_rounded_reciprocal():
    for num_samp in range(4, 33):
        assert abs(norm_factor(num_samp) - 2048 / num_samp) <= 0.5
        assert abs(norm_factor(num_samp) * num_samp / 2048 - 1) < 0.006


def test_offset_of_the_block_number():
    assert [position_offset(32, b) for b in (0, 1, 2, 3, 65535)] == [0, 19, 7, 27, 12]
    assert positions(32, 4, 1) == [19, 27, 3, 11]
    assert all(position_offset(4, b) < 4 for b in range(0, 65536, 7))


def test_every_lane_takes_part_when_n_samp_is_s():
    for symbols in (4, 32):
        for block in range(0, 65536, 997):
            assert sorted(positions(symbols, symbols, block)) == list(range(symbols))


def test_positions_of_a_short_superframe_visit_every_lane():
    # The full build at L = 96: blocks three apart hold the same superframe
    # positions, and their gradient lanes must not repeat one fixed set
    for start in range(3):
        seen = set()
        for block in range(start, start + 3 * 64, 3):
            lanes = positions(32, 4, block)
            assert len(set(lanes)) == 4
            seen.update(lanes)
        assert seen == set(range(32))
