# =============================================================================
# parts.sh : parts of the bottom-up dl_top build
# =============================================================================

design=dl_top
lists=rtl/dl_rtl.f
sdc=syn/top/constraints.sdc

# The unit netlists come from make synth of the same build.
parts="ingress ted interp mimo err grad foe cpr frame demap mon csr"
part_runs=0
