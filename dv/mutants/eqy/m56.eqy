# =============================================================================
# m56.eqy : the error rounding of mutant M56 against the original
# =============================================================================
# The mutant also saturates a value equal to the minimum, which the original
# returns unchanged, so the two functions agree.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m56_gold.sv --top m56_round
prep -top m56_round

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m56_gate.sv --top m56_round
prep -top m56_round

[collect *]
group *

[strategy sat]
use sat
depth 1
