# =============================================================================
# test_foe_lock.py : settled-frequency tag and frequency-lock windows of dl_foe
# =============================================================================

from dataclasses import replace

from dl_model.config import reset_config
from dl_model.foe import Foe
from dl_model.params import build
from dl_model.qam import FMT_16QAM, FMT_QPSK

SIZES = build("reduced")
C = 32


def config(fmt=FMT_16QAM, lock_len=0, lock_th=3, **fields):
    return replace(reset_config(), fmt=fmt, foe_lock_len=lock_len, foe_lock_th=lock_th, **fields)


def pilot_updates(foe, errors, cfg):
    """Pilot updates with the given phase errors. Returns T after each."""
    tags = []
    for e in errors:
        foe.pilot_update(e, cfg)
        tags.append(foe.final)
    return tags


def windows(foe, cfg, spans):
    """Lock test alone, one window per (frequency, detector error) pair held
    over the window. Returns T after each window."""
    tags = []
    for freq, error in spans:
        for _ in range(1 << (cfg.foe_lock_len + 5)):
            foe.freq = freq
            foe.lock_test(cfg, error)
        tags.append(foe.final)
    return tags


# =============================================================================
# Windows
# =============================================================================
def test_reset_values_give_32_updates_and_8_units():
    cfg = reset_config()
    assert (cfg.foe_lock_len, cfg.foe_lock_th) == (0, 3)


def test_steady_loop_sets_the_tag_at_the_end_of_the_third_window():
    # The first window only gives a mean, the next two pass
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [0] * 120, config())
    assert tags.index(1) == 3 * C - 1
    assert all(tags[3 * C - 1:])


def test_longer_window():
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [0] * 400, config(lock_len=2))
    assert tags.index(1) == 3 * 128 - 1


def test_moving_loop_fails_every_window():
    # The integrator moves F by 4 units per update, 128 units per window
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [16384] * 200, config(foe_kp_shift=30, foe_ki_shift=12))
    assert foe.freq == 800
    assert not any(tags)


def test_mean_frequency_bound_is_inclusive():
    cfg = config()
    assert windows(Foe(SIZES), cfg, [(0, 0), (8, 0), (16, 0)]) == [0, 0, 1]
    assert windows(Foe(SIZES), cfg, [(0, 0), (8, 0), (-1, 0)]) == [0, 0, 0]
    assert windows(Foe(SIZES), cfg, [(0, 0), (9, 0), (9, 0), (9, 0)]) == [0, 0, 0, 1]


def test_mean_error_bound_is_inclusive():
    # 2^(3 + 5 + 1) = 512 over 32 updates, a mean of 16
    cfg = config(fmt=FMT_QPSK)
    assert windows(Foe(SIZES), cfg, [(100, 16)] * 3) == [0, 0, 1]
    assert windows(Foe(SIZES), cfg, [(100, -16)] * 3) == [0, 0, 1]
    assert windows(Foe(SIZES), cfg, [(100, 17)] * 4) == [0, 0, 0, 0]


def test_mean_is_floored():
    # A sum of -1 over the window has the mean -1, a sum of 31 the mean 0
    cfg = config()
    foe = Foe(SIZES)
    for freq in [-1] + [0] * (C - 1):
        foe.freq = freq
        foe.lock_test(cfg)
    assert foe.lock_mean == -1
    for freq in [1] * (C - 1) + [0]:
        foe.freq = freq
        foe.lock_test(cfg)
    assert foe.lock_mean == 0


def test_jitter_within_the_window_averages_out():
    # F swings by 200 units from update to update about a steady mean
    cfg = config()
    foe = Foe(SIZES)
    tags = []
    for k in range(3 * C):
        foe.freq = 100 if k % 2 else -100
        foe.lock_test(cfg)
        tags.append(foe.final)
    assert tags.index(1) == 3 * C - 1


def test_failed_window_clears_the_run():
    cfg = config()
    # The pass of the second window is lost by the failure of the third
    assert windows(Foe(SIZES), cfg, [(0, 0), (0, 0), (20, 0), (20, 0), (20, 0)]) == [0, 0, 0, 0, 1]
    assert windows(Foe(SIZES), cfg, [(0, 0), (0, 100), (0, 0), (0, 0)]) == [0, 0, 0, 1]


def test_window_uses_the_frequency_before_the_update():
    # The last update of each window moves F, but the window sums F before it
    cfg = config(foe_kp_shift=30, foe_ki_shift=0)
    foe = Foe(SIZES)
    tags = pilot_updates(foe, ([0] * (C - 1) + [100]) * 3, cfg)
    assert foe.freq == 300
    assert foe.lock_mean == 200
    assert tags == [0] * (3 * C)


# =============================================================================
# Load, restart and format
# =============================================================================
def test_load_restarts_the_windows_and_keeps_the_tag():
    cfg = config()
    foe = Foe(SIZES)
    pilot_updates(foe, [0] * (2 * C + 20), cfg)
    assert foe.final == 0
    foe.load(100)
    tags = pilot_updates(foe, [0] * (3 * C), cfg)
    assert tags.index(1) == 3 * C - 1
    foe.load(-50)
    assert foe.final == 1
    assert foe.freq == 50
    assert (foe.lock_count, foe.lock_valid, foe.lock_passed) == (0, False, False)


def test_restart_clears_the_tag_and_the_windows():
    cfg = config()
    foe = Foe(SIZES)
    pilot_updates(foe, [0] * (3 * C), cfg)
    assert foe.final == 1
    foe.clear_loop()
    assert foe.final == 0
    tags = pilot_updates(foe, [0] * (3 * C), cfg)
    assert tags.index(1) == 3 * C - 1


def test_qpsk_detector_updates_count():
    cfg = config(fmt=FMT_QPSK)
    foe = Foe(SIZES)
    tags = []
    for b in range(1, 3 * C + 9):
        foe.block = b
        foe.update(b, 0, cfg, 1)
        tags.append(foe.final)
    assert tags.index(1) == 3 * C - 1


def test_qpsk_detector_error_enters_the_sum():
    # An angle of 160 against a lagged frequency of zero gives e = 20
    cfg = config(fmt=FMT_QPSK)
    foe = Foe(SIZES)
    for b in range(1, C):
        foe.block = b
        foe.update(b, 160, cfg, 1)
    assert foe.lock_error_sum == 20 * (C - 1)
    assert foe.lock_freq_sum > 0


def test_updates_not_made_do_not_count():
    cfg = config(fmt=FMT_QPSK)
    foe = Foe(SIZES)
    for b in range(1, 3 * C + 9):
        foe.block = b
        foe.update(b, 0, cfg, 0)
        foe.update(b, 0, replace(cfg, foe_freeze=1), 1)
    assert foe.final == 0
    assert foe.lock_count == 0 and not foe.lock_valid


def test_settings_of_the_block_of_the_update():
    # Windows of 64 updates at LOCK_LEN 1 after 20 updates at LOCK_LEN 0
    foe = Foe(SIZES)
    pilot_updates(foe, [0] * 20, config(lock_len=0))
    tags = pilot_updates(foe, [0] * 200, config(lock_len=1))
    assert tags.index(1) == 43 + 2 * 64


def test_smaller_window_closes_at_once():
    # 40 updates counted at LOCK_LEN 1, then LOCK_LEN 0 closes at the next
    foe = Foe(SIZES)
    pilot_updates(foe, [0] * 40, config(lock_len=1))
    assert foe.lock_count == 40
    pilot_updates(foe, [0], config(lock_len=0))
    assert foe.lock_count == 0 and foe.lock_valid
