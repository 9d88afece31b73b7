# =============================================================================
# m47.eqy : the tap count clamp of mutant M47 against the original
# =============================================================================
# The mutant leaves a request of exactly MAX_TAPS to the rounding branch,
# which returns the same count because MAX_TAPS is a multiple of four. The
# full build (24 taps) is proved here.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m47_gold.sv --top m47_clamp
prep -top m47_clamp

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m47_gate.sv --top m47_clamp
prep -top m47_clamp

[collect *]
group *

[strategy sat]
use sat
depth 1
