# =============================================================================
# test_foe_lock.py : settled-frequency tag and frequency-lock window of dl_foe
# =============================================================================

from dataclasses import replace

from dl_model.config import reset_config
from dl_model.foe import Foe
from dl_model.params import build
from dl_model.qam import FMT_16QAM, FMT_QPSK

SIZES = build("reduced")


def config(fmt=FMT_16QAM, lock_len=0, lock_th=3, **fields):
    return replace(reset_config(), fmt=fmt, foe_lock_len=lock_len, foe_lock_th=lock_th, **fields)


def pilot_updates(foe, errors, cfg):
    """Pilot updates with the given phase errors. Returns T after each."""
    tags = []
    for e in errors:
        foe.pilot_update(e, cfg)
        tags.append(foe.final)
    return tags


# =============================================================================
# Window
# =============================================================================
def test_reset_values_give_32_updates_and_8_units():
    cfg = reset_config()
    assert (cfg.foe_lock_len, cfg.foe_lock_th) == (0, 3)


def test_steady_loop_passes_at_the_last_update_of_the_window():
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [0] * 40, config())
    assert tags.index(1) == 31
    assert all(tags[31:])


def test_longer_window():
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [0] * 140, config(lock_len=2))
    assert tags.index(1) == 127


def test_moving_loop_fails_every_window():
    # The integrator moves F by 4 units per update, 124 units per window
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [16384] * 100, config(foe_kp_shift=30, foe_ki_shift=12))
    assert foe.freq == 400
    assert not any(tags)


def test_bound_is_inclusive():
    # At ki 0 an error of 1 moves F by one unit
    cfg = config(foe_kp_shift=30, foe_ki_shift=0, lock_th=3)
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [0] + [1] * 8 + [0] * 23, cfg)
    assert foe.freq == 8
    assert tags[31] == 1
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [0] + [1] * 9 + [0] * 22, cfg)
    assert foe.freq == 9
    assert tags[31] == 0


def test_window_uses_the_frequency_before_the_update():
    # The last update of the window moves F, but the test sees F before it
    cfg = config(foe_kp_shift=30, foe_ki_shift=0)
    foe = Foe(SIZES)
    tags = pilot_updates(foe, [0] * 31 + [100], cfg)
    assert foe.freq == 100
    assert tags[31] == 1


# =============================================================================
# Load, restart and format
# =============================================================================
def test_load_restarts_the_window_and_keeps_the_tag():
    cfg = config()
    foe = Foe(SIZES)
    pilot_updates(foe, [0] * 20, cfg)
    foe.load(100)
    tags = pilot_updates(foe, [0] * 32, cfg)
    assert tags.index(1) == 31
    foe.load(-50)
    assert foe.final == 1
    assert foe.freq == 50


def test_restart_clears_the_tag_and_the_window():
    cfg = config()
    foe = Foe(SIZES)
    pilot_updates(foe, [0] * 32, cfg)
    assert foe.final == 1
    foe.clear_loop()
    assert foe.final == 0
    tags = pilot_updates(foe, [0] * 32, cfg)
    assert tags.index(1) == 31


def test_qpsk_detector_updates_count():
    cfg = config(fmt=FMT_QPSK)
    foe = Foe(SIZES)
    tags = []
    for b in range(1, 41):
        foe.block = b
        foe.update(b, 0, cfg, 1)
        tags.append(foe.final)
    assert tags.index(1) == 31


def test_updates_not_made_do_not_count():
    cfg = config(fmt=FMT_QPSK)
    foe = Foe(SIZES)
    for b in range(1, 41):
        foe.block = b
        foe.update(b, 0, cfg, 0)
        foe.update(b, 0, replace(cfg, foe_freeze=1), 1)
    assert foe.final == 0
    assert foe.lock_count == 0


def test_settings_of_the_block_of_the_update():
    # A window of 32 updates at LOCK_LEN 0, then the block asks for 64
    foe = Foe(SIZES)
    pilot_updates(foe, [0] * 20, config(lock_len=0))
    tags = pilot_updates(foe, [0] * 60, config(lock_len=1))
    assert tags.index(1) == 43
