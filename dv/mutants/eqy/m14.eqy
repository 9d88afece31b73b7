# =============================================================================
# m14.eqy : the power widening of mutant M14 against the original
# =============================================================================
# The mutant widens the bound of the zero padding to take index PAIRS. The loop
# ends at N1*GROUP - 1, and PAIRS (the lane count) is a multiple of GROUP in
# every build, so the changed bound is never reached. The full build is proved.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m14_gold.sv --top m14_widen
prep -top m14_widen

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m14_gate.sv --top m14_widen
prep -top m14_widen

# One partition for the whole output instead of one per bit
[collect *]
group *

[strategy sat]
use sat
depth 1
