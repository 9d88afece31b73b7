# =============================================================================
# m51.eqy : the error rounding of mutant M51 against the original
# =============================================================================
# The mutant shifts in zeros instead of sign bits, but the cast to SCALED_W
# drops exactly the ERR_SHIFT filled bits, so the two functions agree.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m51_gold.sv --top m51_round
prep -top m51_round

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m51_gate.sv --top m51_round
prep -top m51_round

[collect *]
group *

[strategy sat]
use sat
depth 1
