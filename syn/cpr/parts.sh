# =============================================================================
# parts.sh : parts of the bottom-up dl_cpr build
# =============================================================================

design=dl_cpr
lists="rtl/dl_common.f rtl/foe/foe.f rtl/cpr/cpr.f"
sdc=syn/constraints.sdc

# Every kept submodule of the unit config that sits directly below dl_cpr.
# The parts keep their own window sums and minimum search whole.
parts="cpr_window cpr_bps cpr_unwrap cordic_vec sincos derotate"
part_runs=1
