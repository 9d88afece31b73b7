# =============================================================================
# m49.eqy : the error rounding of mutant M49 against the original
# =============================================================================
# The mutant also saturates a value equal to the maximum, which the original
# returns unchanged, so the two functions agree.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m49_gold.sv --top m49_round
prep -top m49_round

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m49_gate.sv --top m49_round
prep -top m49_round

[collect *]
group *

[strategy sat]
use sat
depth 1
